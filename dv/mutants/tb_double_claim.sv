module tb_double_claim
  import akm_pkg::*;
#(
    parameter int LinkIndex = 1
);

  localparam int Modules = 4;
  localparam int Ports = 4;
  localparam int Links = 4;
  localparam int ModuleIndex = 2;
  localparam int Slots = 60;
  localparam int DoubleClaimBit = 8;
  localparam logic [EventLocationWidth-1:0] Location =
      EventLocationWidth'(LinkIndex * MaxModules + ModuleIndex);

  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  akm_link_if link ();
  akm_notice_if #(.Links(Links)) notices[Modules] ();
  akm_buf_wr_if #(
      .QueueWidth($clog2(Ports)),
      .TagWidth  (ModuleWidth)
  ) buffer_write ();
  akm_credit_event_if lost ();
  akm_credit_event_if arrived ();
  akm_event_if events ();

  akm_link_receiver #(
      .Modules    (Modules),
      .Ports      (Ports),
      .Links      (Links),
      .ModuleIndex(ModuleIndex),
      .LinkIndex  (LinkIndex)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .link        (link),
      .notices     (notices),
      .buffer_write(buffer_write),
      .lost        (lost),
      .arrived     (arrived),
      .events      (events)
  );

  assign buffer_write.reserve_ready = 1'b1;
  assign link.data = '0;
  assign link.side = '0;

  // slot count from the first cycle after reset
  int slot_cycle;
  int slot_number;

  always @(posedge clk) begin
    if (rst) begin
      slot_cycle  <= 0;
      slot_number <= 0;
    end else begin
      slot_cycle <= (slot_cycle + 1) % SlotCycles;
      if (slot_cycle == SlotCycles - 1) slot_number <= slot_number + 1;
    end
  end

  // notices
  logic [Modules-1:0][Links-1:0] notice_valid;
  logic [Modules-1:0][Links-1:0][PortWidth-1:0] notice_port;

  for (genvar source = 0; source < Modules; source++) begin : g_notice
    assign notices[source].valid  = notice_valid[source];
    assign notices[source].port   = notice_port[source];
    assign notices[source].parity = ^{notice_valid[source], notice_port[source]};
  end

  // expected double claims
  typedef struct {
    int slot;
    logic [EventDetailWidth-1:0] detail;
  } claim_event_t;

  claim_event_t expected[$];
  claim_event_t seen[$];
  int errors;

  function automatic void fail(string message);
    errors++;
    $error("tb: %s", message);
  endfunction

  always @(posedge clk) begin
    if (!rst && events.valid && events.event_info.code == EvNoticeParity) begin
      claim_event_t item;
      item.slot   = int'(events.event_info.slot);
      item.detail = events.event_info.detail;
      seen.push_back(item);
      if (events.event_info.location !== Location) begin
        fail($sformatf(
             "EvNoticeParity location %0d, expected %0d", events.event_info.location, Location));
      end
    end
  end

  task automatic drive_slot(int slot);
    logic [Modules-1:0] mask;
    int pick;
    while (slot_cycle != SlotCycles - 1) @(negedge clk);
    @(negedge clk);
    pick = int'($urandom_range(3));
    mask = (pick == 0) ? Modules'($urandom_range((1 << Modules) - 1)) : '0;
    if (pick != 0) begin
      while ($countones(mask) < 2) mask[$urandom_range(Modules-1)] = 1'b1;
    end
    notice_valid = '0;
    for (int source = 0; source < Modules; source++) begin
      for (int r = 0; r < Links; r++) begin
        notice_valid[source][r] = (r == LinkIndex) ? mask[source] : 1'($urandom_range(1));
        notice_port[source][r]  = PortWidth'($urandom_range(Ports - 1));
      end
    end
    if ($countones(mask) >= 2) begin
      claim_event_t item;
      item.slot = slot_number;
      item.detail = '0;
      item.detail[Modules-1:0] = mask;
      item.detail[DoubleClaimBit] = 1'b1;
      expected.push_back(item);
    end
    @(negedge clk);
    notice_valid = '0;
  endtask

  initial begin
    errors = 0;
    notice_valid = '0;
    notice_port = '0;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    for (int slot = 0; slot < Slots; slot++) drive_slot(slot);
    repeat (4 * SlotCycles) @(negedge clk);

    if (seen.size() != expected.size()) begin
      fail($sformatf("%0d double claim events, expected %0d", seen.size(), expected.size()));
    end
    foreach (expected[e]) begin
      if (e >= seen.size()) break;
      if (seen[e].slot != expected[e].slot || seen[e].detail !== expected[e].detail) begin
        fail($sformatf(
             "double claim event %0d: slot %0d detail %h, expected slot %0d detail %h",
             e,
             seen[e].slot,
             seen[e].detail,
             expected[e].slot,
             expected[e].detail
             ));
      end
    end
    $display("tb: %0d slots, %0d double claims expected, %0d seen", Slots, expected.size(),
             seen.size());
    if (expected.size() == 0) fail("no double claim was driven");
    if (errors == 0) $display("TEST PASSED: double_claim LinkIndex=%0d", LinkIndex);
    else $display("TEST FAILED: double_claim LinkIndex=%0d, %0d errors", LinkIndex, errors);
    $finish;
  end

  initial begin
    #1000000;
    $fatal(1, "tb: watchdog expired");
  end

endmodule
