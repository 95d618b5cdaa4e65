module tb_fault_masking
  import akm_pkg::*;
#(
    parameter int Modules = 4,
    parameter int Links   = 4
);

  localparam int Sources = Modules + Links + Modules;
  localparam int CountWidth = 16;
  localparam int CountMax = 2 ** CountWidth - 1;
  localparam int ChargeMax = 2 ** ChargeWidth - 1;
  localparam int RandomCycles = 3000;
  localparam int SaturatedCycles = 600;
  localparam int TargetCm = 2;

  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [SlotCycleWidth-1:0] slot_cycle;
  logic [SlotWidth-1:0] slot_number;
  logic slot_last;

  charge_t [Sources-1:0][MaxModules-1:0] lane_charge;
  logic [MaxModules-1:0] software_mask;
  logic [MaxModules-1:0] auto_mask_clear;
  logic [CountWidth-1:0] link_threshold;
  logic [3:0] auto_mask_limit;
  logic [MaxModules-1:0] auto_mask;
  logic [MaxModules-1:0] effective_mask;
  logic mask_update;
  logic [MaxModules-1:0] mask_value;
  logic cm_masked;
  logic threshold_crossed;
  logic own_valid;
  event_t own_info;
  logic [ModuleWidth-1:0] read_cm;
  logic [ModuleWidth-1:0] read_om;
  link_error_e read_kind;
  logic [31:0] read_link_count;
  logic [CountWidth-1:0] read_mask_count;

  assign slot_last = (slot_cycle == SlotCycleWidth'(LastSlotCycle));

  akm_fault_masking #(
      .Modules(Modules),
      .Links  (Links)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .slot_number      (slot_number),
      .slot_last        (slot_last),
      .lane_charge      (lane_charge),
      .software_mask    (software_mask),
      .auto_mask_clear  (auto_mask_clear),
      .link_threshold   (link_threshold),
      .auto_mask_limit  (auto_mask_limit),
      .auto_mask        (auto_mask),
      .effective_mask   (effective_mask),
      .mask_update      (mask_update),
      .mask_value       (mask_value),
      .cm_masked        (cm_masked),
      .threshold_crossed(threshold_crossed),
      .own_valid        (own_valid),
      .own_info         (own_info),
      .read_cm          (read_cm),
      .read_om          (read_om),
      .read_kind        (read_kind),
      .read_link_count  (read_link_count),
      .read_mask_count  (read_mask_count)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_cycle  <= '0;
      slot_number <= '0;
    end else begin
      slot_cycle <= slot_cycle + 1'b1;
      if (slot_last) slot_number <= slot_number + 1'b1;
    end
  end

  // reference masking count per CM, from the masking rules of the fault manager
  int count[Links];
  int registered_charge[Links];
  bit effective_previous[Links];
  int errors;
  int checks;
  int target_reads_at_top;
  int target_charged_at_top;
  int target_overflows;
  int clears;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("tb: %s", message);
  endfunction

  function automatic int lane_sum(int cm);
    int sum;
    sum = 0;
    for (int lane = 0; lane < Sources; lane++) begin
      sum += int'(lane_charge[lane][cm].message) + int'(lane_charge[lane][cm].link);
    end
    return sum;
  endfunction

  // Inputs change at the falling edge. The rising edge sees the outputs of the
  // cycle that ends there, before any register of the unit moves.
  always @(posedge clk) begin
    if (!rst) begin
      logic [MaxModules-1:0] expected_effective;
      expected_effective = software_mask & MaxModules'((1 << Links) - 1);

      if (effective_mask !== expected_effective) begin
        fail($sformatf("effective mask %b, expected %b", effective_mask, expected_effective));
      end
      if (auto_mask !== '0) fail($sformatf("automatic mask %b with the limit at 0", auto_mask));

      if (int'(read_cm) < Links) begin
        checks++;
        if (read_mask_count !== CountWidth'(count[int'(read_cm)])) begin
          fail($sformatf(
               "CM %0d masking count %0d, expected %0d",
               read_cm,
               read_mask_count,
               count[int'(read_cm)]
               ));
        end
        if (int'(read_cm) == TargetCm && count[TargetCm] == CountMax) target_reads_at_top++;
      end

      for (int cm = 0; cm < Links; cm++) begin
        bit falling;
        falling = effective_previous[cm] && !expected_effective[cm];
        if (cm == TargetCm && !falling && registered_charge[cm] != 0) begin
          if (count[cm] == CountMax) target_charged_at_top++;
          else if (count[cm] + registered_charge[cm] > CountMax) target_overflows++;
        end
        if (falling) begin
          count[cm] = 0;
          clears++;
        end else if (count[cm] + registered_charge[cm] > CountMax) begin
          count[cm] = CountMax;
        end else begin
          count[cm] = count[cm] + registered_charge[cm];
        end
        registered_charge[cm]  = lane_sum(cm);
        effective_previous[cm] = expected_effective[cm];
      end
    end
  end

  // charges of one CM, filled lane by lane
  task automatic place_charge(int cm, int total);
    int remaining;
    remaining = total;
    for (int lane = 0; lane < Sources && remaining > 0; lane++) begin
      int part;
      part = (remaining > ChargeMax) ? ChargeMax : remaining;
      lane_charge[lane][cm].message = ChargeWidth'(part);
      remaining -= part;
    end
    for (int lane = 0; lane < Sources && remaining > 0; lane++) begin
      int part;
      part = (remaining > ChargeMax) ? ChargeMax : remaining;
      lane_charge[lane][cm].link = ChargeWidth'(part);
      remaining -= part;
    end
  endtask

  task automatic clear_charges();
    for (int lane = 0; lane < Sources; lane++) begin
      for (int cm = 0; cm < MaxModules; cm++) begin
        lane_charge[lane][cm] = '0;
      end
    end
  endtask

  task automatic random_charges(int cm, int percent);
    for (int lane = 0; lane < Sources; lane++) begin
      lane_charge[lane][cm] = '0;
      if ($urandom_range(0, 99) < percent) begin
        lane_charge[lane][cm].message = ChargeWidth'($urandom);
        lane_charge[lane][cm].link = ChargeWidth'($urandom);
        lane_charge[lane][cm].link_kind = link_error_e'($urandom);
      end
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    read_cm   = ModuleWidth'($urandom_range(0, Links - 1));
    read_om   = ModuleWidth'($urandom_range(0, Modules - 1));
    read_kind = link_error_e'($urandom);
  endtask

  task automatic random_traffic(int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      next_cycle();
      for (int cm = 0; cm < Links; cm++) random_charges(cm, 10);
      if (cycle % 40 == 0) software_mask = MaxModules'($urandom) & MaxModules'($urandom);
      if (cycle % 300 == 0) link_threshold = CountWidth'($urandom_range(0, 40));
    end
  endtask

  // mask and unmask every CM, so every count starts again from zero
  task automatic clear_all();
    next_cycle();
    clear_charges();
    software_mask = '1;
    repeat (3) next_cycle();
    software_mask = '0;
    repeat (3) next_cycle();
  endtask

  initial begin
    errors = 0;
    checks = 0;
    target_reads_at_top = 0;
    target_charged_at_top = 0;
    target_overflows = 0;
    clears = 0;
    for (int cm = 0; cm < Links; cm++) begin
      count[cm] = 0;
      registered_charge[cm] = 0;
      effective_previous[cm] = 1'b0;
    end
    clear_charges();
    software_mask = '0;
    auto_mask_clear = '0;
    link_threshold = '0;
    auto_mask_limit = '0;
    read_cm = '0;
    read_om = '0;
    read_kind = LinkErrorCrc;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // small random charges with masks set and cleared
    random_traffic(RandomCycles);
    clear_all();

    // Full charges take the target CM close to the top, then small ones bring
    // it there, so that both the jump past the top and an exact landing are
    // possible. The threshold stays at its largest value throughout.
    link_threshold = CountWidth'(CountMax);
    while (count[TargetCm] < CountMax - 2000) begin
      next_cycle();
      place_charge(TargetCm, 2 * Sources * ChargeMax);
      for (int cm = 0; cm < Links; cm++) if (cm != TargetCm) random_charges(cm, 10);
    end
    while (count[TargetCm] < CountMax) begin
      next_cycle();
      clear_charges();
      place_charge(TargetCm, $urandom_range(0, 40));
      for (int cm = 0; cm < Links; cm++) if (cm != TargetCm) random_charges(cm, 10);
    end

    // charges go on at the top, full ones and then random ones
    for (int cycle = 0; cycle < SaturatedCycles; cycle++) begin
      next_cycle();
      clear_charges();
      if (cycle < SaturatedCycles / 2) place_charge(TargetCm, 2 * Sources * ChargeMax);
      else random_charges(TargetCm, 50);
      for (int cm = 0; cm < Links; cm++) if (cm != TargetCm) random_charges(cm, 10);
    end

    // an unmask clears a saturated count, which then counts from zero
    next_cycle();
    software_mask = MaxModules'(1 << TargetCm);
    repeat (4) next_cycle();
    software_mask = '0;
    clear_charges();
    place_charge(TargetCm, 7);
    repeat (20) next_cycle();
    clear_charges();
    repeat (4) next_cycle();
    if (count[TargetCm] == 0 || count[TargetCm] == CountMax) begin
      fail($sformatf("target CM count %0d after the unmask and new charges", count[TargetCm]));
    end

    $display("tb: %0d reads checked, %0d at the top, %0d charged cycles at the top", checks,
             target_reads_at_top, target_charged_at_top);
    $display("tb: %0d overflows, %0d clears", target_overflows, clears);
    if (target_reads_at_top < 50) fail("too few reads of the saturated count");
    if (target_charged_at_top < SaturatedCycles / 2) fail("too few charges added at the top");
    if (target_overflows == 0) fail("no charge carried the count past the top");
    if (errors == 0) $display("TEST PASSED: fault masking Modules=%0d Links=%0d", Modules, Links);
    else
      $display(
          "TEST FAILED: fault masking Modules=%0d Links=%0d, %0d errors", Modules, Links, errors
      );
    $finish;
  end

endmodule
