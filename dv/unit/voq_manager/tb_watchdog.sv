module tb_watchdog
  import akm_pkg::*;
#(
    parameter int Queues = 4
);

  localparam int CountMax = 2 ** WatchdogWidth - 1;
  localparam int RandomSlots = 400;
  localparam int LongWait = CountMax + 6;
  localparam int LateGrantSlot = 8;

  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [SlotCycleWidth-1:0] slot_cycle;
  logic slot_last;
  logic [WatchdogWidth-1:0] threshold;
  logic [Queues-1:0] in_sample;
  logic [Queues-1:0] granted;
  logic [Queues-1:0] starved;

  assign slot_last = (slot_cycle == SlotCycleWidth'(LastSlotCycle));

  akm_voq_watchdog #(
      .Queues(Queues)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .slot_last(slot_last),
      .threshold(threshold),
      .in_sample(in_sample),
      .granted  (granted),
      .starved  (starved)
  );

  always_ff @(posedge clk) begin
    if (rst) slot_cycle <= '0;
    else slot_cycle <= slot_cycle + 1'b1;
  end

  // reference count per VOQ, from the watchdog rules of the VOQ manager
  int count[Queues];
  bit reported[Queues];
  int reports[Queues];
  int saturated_reports;
  int saturated_slots;
  int errors;

  function automatic void fail(string message);
    errors++;
    $error("tb: %s", message);
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      for (int v = 0; v < Queues; v++) begin
        bit expect_report;
        int next_count;
        next_count = count[v];
        expect_report = 1'b0;
        if (slot_last && granted[v]) begin
          next_count = 0;
        end else if (slot_last && in_sample[v]) begin
          next_count = (count[v] == CountMax) ? CountMax : count[v] + 1;
          expect_report = (threshold != '0) && !reported[v] && (next_count >= int'(threshold));
        end
        if (starved[v] != expect_report) begin
          fail($sformatf(
               "VOQ %0d starved %0b, expected %0b, count %0d threshold %0d",
               v,
               starved[v],
               expect_report,
               count[v],
               threshold
               ));
        end
        if (slot_last) begin
          if (granted[v]) reported[v] = 1'b0;
          if (expect_report) begin
            reported[v] = 1'b1;
            reports[v]++;
            if (count[v] == CountMax) saturated_reports++;
          end
          if (in_sample[v] && !granted[v] && count[v] == CountMax) saturated_slots++;
        end
        count[v] = next_count;
      end
    end
  end

  // inputs change at the falling edge, so each holds for a whole slot
  task automatic next_slot();
    do @(negedge clk); while (slot_cycle != '0);
  endtask

  task automatic run_slots(int slots);
    repeat (slots) next_slot();
  endtask

  task automatic random_traffic(int slots);
    for (int slot = 0; slot < slots; slot++) begin
      in_sample = Queues'($urandom);
      granted   = Queues'($urandom) & Queues'($urandom);
      if (slot % 50 == 0) threshold = WatchdogWidth'($urandom_range(0, 6));
      next_slot();
    end
  endtask

  initial begin
    errors = 0;
    saturated_reports = 0;
    saturated_slots = 0;
    for (int v = 0; v < Queues; v++) begin
      count[v] = 0;
      reported[v] = 1'b0;
      reports[v] = 0;
    end
    threshold = '0;
    in_sample = '0;
    granted = '0;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // small thresholds under random samples and grants
    random_traffic(RandomSlots);
    granted   = '1;
    in_sample = '0;
    next_slot();

    // Wait past the top of the count with the watchdog off, so that a count
    // that wrapped would not reach the threshold raised afterwards. VOQ 1 is
    // granted once early and reaches the top only after the raise.
    threshold = '0;
    granted   = '0;
    in_sample = Queues'(3);
    run_slots(LateGrantSlot);
    granted = Queues'(2);
    next_slot();
    granted = '0;
    run_slots(LongWait - LateGrantSlot - 1);

    // VOQ 0 reports at once from its saturated count, VOQ 1 on reaching the top
    threshold = WatchdogWidth'(CountMax);
    run_slots(2 * LateGrantSlot);
    if (reports[0] == 0 || reports[1] == 0) begin
      fail("no report after the threshold was raised to the top of the count");
    end

    // after a grant the count starts again from zero
    granted = '1;
    next_slot();
    granted   = '0;
    threshold = WatchdogWidth'(3);
    run_slots(6);
    in_sample = '0;
    next_slot();

    $display("tb: reports per VOQ %p, %0d from a saturated count, %0d saturated waiting slots",
             reports, saturated_reports, saturated_slots);
    if (saturated_reports == 0) fail("no report came from a saturated count");
    if (saturated_slots == 0) fail("no count waited at saturation");
    if (errors == 0) $display("TEST PASSED: watchdog Queues=%0d", Queues);
    else $display("TEST FAILED: watchdog Queues=%0d, %0d errors", Queues, errors);
    $finish;
  end

endmodule
