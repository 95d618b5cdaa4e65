module tb_link_receiver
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

  // link beats, registered by the receiver one cycle before its beat-0 cycle
  localparam int BeatZeroCycle = (LinkIndex + 5) % SlotCycles;
  localparam int DriveCycle = (BeatZeroCycle + SlotCycles - 1) % SlotCycles;

  logic [BeatWidth-1:0] link_data;
  link_side_t link_side;

  assign link.data = link_data;
  assign link.side = link_side;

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

  // cell starts and lost pulses as written by the receiver
  typedef struct {
    int   tag;
    int   queue;
    logic bad;
  } cell_start_t;

  cell_start_t expected_starts[$];
  cell_start_t starts[$];
  int lost_pulses;
  int expected_lost;

  always @(posedge clk) begin
    if (!rst && buffer_write.valid && buffer_write.first) begin
      cell_start_t item;
      item.tag   = int'(buffer_write.tag);
      item.queue = int'(buffer_write.queue);
      item.bad   = buffer_write.bad;
      starts.push_back(item);
    end
    if (!rst && lost.valid) lost_pulses++;
  end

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

  // a cell whose beat-0 source made no claim is taken for the lowest claim and marked bad
  task automatic wrong_source_slot();
    logic [Modules-1:0] mask;
    int lowest;
    int source;
    cell_start_t item;
    while (slot_cycle != SlotCycles - 1) @(negedge clk);
    @(negedge clk);
    mask = '0;
    mask[$urandom_range(Modules-1)] = 1'b1;
    if ($urandom_range(2) == 0) mask[$urandom_range(Modules-1)] = 1'b1;
    notice_valid = '0;
    for (int s = 0; s < Modules; s++) begin
      notice_valid[s][LinkIndex] = mask[s];
      for (int r = 0; r < Links; r++) notice_port[s][r] = PortWidth'($urandom_range(Ports - 1));
    end
    lowest = -1;
    for (int s = Modules - 1; s >= 0; s--) if (mask[s]) lowest = s;
    do source = int'($urandom_range(Modules - 1)); while (mask[source]);
    item.tag   = lowest;
    item.queue = int'(notice_port[lowest][LinkIndex]);
    item.bad   = 1'b1;
    expected_starts.push_back(item);
    expected_lost += $countones(mask) - 1;
    if ($countones(mask) >= 2) begin
      claim_event_t claim;
      claim.slot = slot_number;
      claim.detail = '0;
      claim.detail[Modules-1:0] = mask;
      claim.detail[DoubleClaimBit] = 1'b1;
      expected.push_back(claim);
    end
    @(negedge clk);
    notice_valid = '0;
    while (slot_cycle != DriveCycle) @(negedge clk);
    for (int beat = 0; beat < CellBeats; beat++) begin
      link_data = {8{32'($urandom)}};
      link_side = '0;
      link_side.valid = 1'b1;
      link_side.first = (beat == 0);
      link_side.source = ModuleWidth'(source);
      link_side.parity = link_side_parity(link_side);
      @(negedge clk);
    end
    link_side = '0;
  endtask

  task automatic check_starts();
    if (starts.size() != expected_starts.size()) begin
      fail($sformatf("%0d cells written, expected %0d", starts.size(), expected_starts.size()));
    end
    foreach (expected_starts[c]) begin
      if (c >= starts.size()) break;
      if (starts[c].tag != expected_starts[c].tag || starts[c].queue != expected_starts[c].queue
          || starts[c].bad !== expected_starts[c].bad) begin
        fail($sformatf(
             "cell %0d written with tag %0d queue %0d bad %b, expected %0d %0d %b",
             c,
             starts[c].tag,
             starts[c].queue,
             starts[c].bad,
             expected_starts[c].tag,
             expected_starts[c].queue,
             expected_starts[c].bad
             ));
      end
    end
    if (lost_pulses != expected_lost) begin
      fail($sformatf("%0d lost pulses, expected %0d", lost_pulses, expected_lost));
    end
    $display("tb: %0d cells with a source that made no claim, %0d lost pulses",
             expected_starts.size(), lost_pulses);
  endtask

  string test_name;

  initial begin
    errors = 0;
    lost_pulses = 0;
    expected_lost = 0;
    notice_valid = '0;
    notice_port = '0;
    link_data = '0;
    link_side = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "double_claim";
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    if (test_name == "wrong_source") begin
      for (int slot = 0; slot < Slots / 2; slot++) wrong_source_slot();
      repeat (4 * SlotCycles) @(negedge clk);
      check_starts();
    end else begin
      for (int slot = 0; slot < Slots; slot++) drive_slot(slot);
      repeat (4 * SlotCycles) @(negedge clk);
    end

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
    if (test_name == "double_claim" && expected.size() == 0) fail("no double claim was driven");
    if (errors == 0) $display("TEST PASSED: %s LinkIndex=%0d", test_name, LinkIndex);
    else $display("TEST FAILED: %s LinkIndex=%0d, %0d errors", test_name, LinkIndex, errors);
    $finish;
  end

  initial begin
    #1000000;
    $fatal(1, "tb: watchdog expired");
  end

endmodule
