module tb_link_receiver
  import akm_pkg::*;
#(
    parameter int LinkIndex = 1,
    parameter int Modules   = 4,
    parameter int Ports     = 4,
    parameter int Links     = 4
);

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
      .Modules  (Modules),
      .Ports    (Ports),
      .Links    (Links),
      .LinkIndex(LinkIndex)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .module_index(ModuleWidth'(ModuleIndex)),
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

  // notices as the im drives them in cycle 0, through the om input register
  logic [Modules-1:0][Links-1:0] notice_valid;
  logic [Modules-1:0][Links-1:0][PortWidth-1:0] notice_port;
  logic [Modules-1:0] notice_parity_flip;
  logic [Modules-1:0][Links-1:0] notice_valid_q;
  logic [Modules-1:0][Links-1:0][PortWidth-1:0] notice_port_q;
  logic [Modules-1:0] notice_parity_q;

  always @(posedge clk) begin
    notice_valid_q <= notice_valid;
    notice_port_q  <= notice_port;
    for (int source = 0; source < Modules; source++) begin
      notice_parity_q[source] <=
          ^{notice_valid[source], notice_port[source]} ^ notice_parity_flip[source];
    end
  end

  for (genvar source = 0; source < Modules; source++) begin : g_notice
    assign notices[source].valid  = notice_valid_q[source];
    assign notices[source].port   = notice_port_q[source];
    assign notices[source].parity = notice_parity_q[source];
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

  // fault test: every event, charge, lost and arrived pulse and cell start is predicted
  // from the receiver rules of the specification, cycle by cycle
  localparam int FaultScenarios = 150;
  localparam int ScenarioSlots = 3;
  localparam int ScenarioCycles = ScenarioSlots * SlotCycles;
  localparam int BeatZeroOffset = LinkIndex + 5;
  localparam int EventKinds = 5;
  localparam int KindCell = 0;
  localparam int KindLost = 1;
  localparam int KindUnexpected = 2;
  localparam int KindDoubleClaim = 3;
  localparam int KindNoticeParity = 4;
  localparam int MisalignedBit = 8;

  typedef enum int {
    SideClean,
    SideParity,
    SideValidLow,
    SideFirstHigh,
    SideSource
  } side_fault_e;

  typedef struct {
    int source;
    int port;
  } pair_t;

  typedef struct {
    int   tag;
    int   queue;
    logic bad;
    int   beats;
  } written_cell_t;

  int cycle_now;
  bit fault_test;
  event_t raise_info[int];
  charge_t [MaxModules-1:0] charge_expected[int];
  bit resync_expected[int];
  pair_t lost_expected[$];
  pair_t lost_seen[$];
  pair_t arrived_expected[$];
  pair_t arrived_seen[$];
  written_cell_t cells_expected[$];
  written_cell_t cells_seen[$];
  logic [EventKinds-1:0] model_pending;
  event_t model_info[EventKinds];
  int events_checked;
  int dropped_total;
  int raise_total;
  int scenario_count[6];
  int excused_count;
  int both_notice_events;
  int charged_bad_notice_count;

  link_side_t plan_side[ScenarioCycles + 1];
  logic [BeatWidth-1:0] plan_data[ScenarioCycles + 1];

  always @(posedge clk) begin
    if (rst) cycle_now <= 0;
    else cycle_now <= cycle_now + 1;
  end

  function automatic logic [CrcWidth-1:0] reference_crc(logic [BeatWidth-1:0] beats[CellBeats]);
    logic [CrcWidth-1:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < CrcByte; b++) begin
      crc ^= 32'(beats[b/BeatBytes][8*(b%BeatBytes)+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic void add_raise(int at, int kind, event_code_e code, int detail);
    event_t info;
    int key = at * EventKinds + kind;
    if (raise_info.exists(key)) fail($sformatf("tb plans kind %0d twice in cycle %0d", kind, at));
    info.code = code;
    info.location = Location;
    info.detail = EventDetailWidth'(detail);
    info.slot = SlotWidth'(at / SlotCycles);
    raise_info[key] = info;
    raise_total++;
  endfunction

  function automatic void add_charge(int at, link_error_e kind, int count);
    charge_t [MaxModules-1:0] charge;
    charge = '0;
    charge[LinkIndex].link_kind = kind;
    charge[LinkIndex].link = ChargeWidth'(count);
    if (charge_expected.exists(at + 1)) fail($sformatf("tb plans two charges in cycle %0d", at));
    charge_expected[at+1] = charge;
  endfunction

  // an aligned unexpected cell from an IM whose notice failed parity is not charged
  function automatic void add_unexpected(int at, int source, bit misaligned, bit excused = 1'b0);
    add_raise(at, KindUnexpected, EvLinkUnexpected, source | (int'(misaligned) << MisalignedBit));
    if (!excused) add_charge(at, LinkErrorUnexpected, 1);
    resync_expected[at+1] = 1'b1;
  endfunction

  function automatic void add_lost(int at, logic [Modules-1:0] lost, int ports[Modules]);
    if (lost == '0) return;
    add_raise(at, KindLost, EvLinkLost, int'(lost));
    add_charge(at, LinkErrorLost, $countones(lost));
    for (int s = 0; s < Modules; s++) begin
      if (lost[s]) lost_expected.push_back('{source: s, port: ports[s]});
    end
  endfunction

  function automatic int lowest_source(logic [Modules-1:0] mask);
    for (int s = 0; s < Modules; s++) if (mask[s]) return s;
    return -1;
  endfunction

  function automatic link_side_t make_side(bit valid, bit first, int source, bit poison);
    link_side_t side;
    side.valid  = valid;
    side.first  = first;
    side.source = ModuleWidth'(source);
    side.poison = poison;
    side.parity = link_side_parity(side);
    return side;
  endfunction

  // notices of one slot, claims on this link from good, with bad parity on bad
  task automatic drive_notices(logic [Modules-1:0] good, logic [Modules-1:0] bad,
                               output int ports[Modules]);
    for (int s = 0; s < Modules; s++) begin
      for (int r = 0; r < Links; r++) begin
        notice_valid[s][r] = (r == LinkIndex) ? (good[s] || (bad[s] && 1'($urandom_range(1)))) :
            1'($urandom_range(1));
        notice_port[s][r] = PortWidth'($urandom_range(Ports - 1));
      end
      ports[s] = int'(notice_port[s][LinkIndex]);
    end
    notice_parity_flip = bad;
    if (LinkIndex == 0 && bad != '0) begin
      add_raise(cycle_now + NoticeReceiveCycle, KindNoticeParity, EvNoticeParity, int'(bad));
    end
    if ($countones(good) >= 2) begin
      add_raise(cycle_now + NoticeReceiveCycle, KindDoubleClaim, EvNoticeParity,
                int'(good) | (1 << MisalignedBit));
      if (LinkIndex == 0 && bad != '0) both_notice_events++;
    end
  endtask

  function automatic logic [Modules-1:0] random_mask(int most);
    logic [Modules-1:0] mask;
    int count = $urandom_range(most);
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(Modules-1)] = 1'b1;
    return mask;
  endfunction

  // plays the plan, from the current cycle 0 of the first slot to cycle 23
  task automatic play_plan();
    for (int t = 0; t < ScenarioCycles; t++) begin
      link_side = plan_side[t+1];
      link_data = plan_data[t+1];
      if (t == 1) begin
        notice_valid = '0;
        notice_parity_flip = '0;
      end
      if (t < ScenarioCycles - 1) @(negedge clk);
    end
  endtask

  task automatic clear_plan();
    for (int t = 0; t <= ScenarioCycles; t++) begin
      plan_side[t] = '0;
      plan_data[t] = {8{32'($urandom)}};
    end
  endtask

  // one cell slot: notices, an aligned cell or none, and a stray first after it
  // forced >= 0 plays an unexpected cell with bad notices and no stray: 0 from the IM with the
  // bad notice, 1 from another IM, 2 from the IM with the bad notice and bad beat-0 parity
  task automatic fault_scenario(int forced = -1);
    logic [Modules-1:0] good;
    logic [Modules-1:0] bad;
    logic [Modules-1:0] lost;
    int ports[Modules];
    int start;
    int x;
    bit present;
    int source;
    side_fault_e side_fault;
    int fault_beat;
    int poison_beat;
    bit crc_bad;
    bit sideband;
    logic [BeatWidth-1:0] beats[CellBeats];
    logic [CrcWidth-1:0] crc;

    while (slot_cycle != SlotCycles - 1) @(negedge clk);
    @(negedge clk);
    start = cycle_now;
    x = start + BeatZeroOffset;
    clear_plan();
    good = random_mask(3);
    bad  = ($urandom_range(4) == 0) ? random_mask(2) & ~good : '0;
    if (forced < 0) drive_notices(good, bad, ports);

    present = ($urandom_range(3) != 0);
    source = (good != '0 && $urandom_range(4) != 0) ? lowest_source(good) :
        $urandom_range(Modules - 1);
    if (good != '0 && good[source] && $urandom_range(1)) begin
      do source = $urandom_range(Modules - 1); while (!good[source]);
    end
    side_fault = side_fault_e'(($urandom_range(1) == 0) ? 0 : $urandom_range(4));
    fault_beat = (side_fault == SideParity) ? $urandom_range(CellBeats - 1) :
        $urandom_range(1, CellBeats - 1);
    poison_beat = ($urandom_range(5) == 0) ? $urandom_range(CellBeats - 1) : -1;
    if (side_fault == SideValidLow && poison_beat == fault_beat) poison_beat = -1;
    crc_bad = ($urandom_range(5) == 0);

    if (forced >= 0) begin
      good = '0;
      present = 1'b1;
      source = $urandom_range(Modules - 1);
      bad = Modules'(1) << ((forced == 1) ? (source + 1) % Modules : source);
      if ($urandom_range(1)) bad |= Modules'(1) << $urandom_range(Modules - 1);
      if (forced == 1) bad[source] = 1'b0;
      drive_notices(good, bad, ports);
      side_fault = (forced == 2) ? SideParity : SideClean;
      fault_beat = 0;
      poison_beat = -1;
      crc_bad = 1'b0;
    end

    if (present) begin
      for (int b = 0; b < CellBeats; b++) beats[b] = {8{32'($urandom)}};
      crc = reference_crc(beats);
      if (crc_bad) crc ^= 32'(1) << $urandom_range(31);
      beats[CellBeats-1][8*(CrcByte%BeatBytes)+:CrcWidth] = crc;
      for (int b = 0; b < CellBeats; b++) begin
        int at = BeatZeroOffset + b;
        plan_data[at] = beats[b];
        plan_side[at] = make_side(1'b1, b == 0, source, b == poison_beat);
        if (b == fault_beat) begin
          case (side_fault)
            SideParity: plan_side[at].parity = !plan_side[at].parity;
            SideValidLow: plan_side[at] = make_side(1'b0, 1'b0, source, 1'b0);
            SideFirstHigh: plan_side[at] = make_side(1'b1, 1'b1, source, b == poison_beat);
            SideSource:
            plan_side[at] = make_side(1'b1, 1'b0, (source + 1) % Modules, b == poison_beat);
            default: ;
          endcase
        end
      end
    end

    if (present && good == '0) begin
      // no claim: dropped, and a first inside it is a misaligned start
      bit excused;
      scenario_count[0]++;
      excused = bad[source] && !(side_fault == SideParity && fault_beat == 0);
      if (excused) excused_count++;
      else if (bad != '0) charged_bad_notice_count++;
      add_unexpected(x, source, 1'b0, excused);
      if (side_fault == SideFirstHigh) add_unexpected(x + fault_beat, source, 1'b1);
    end else if (present) begin
      int matched = good[source] ? source : lowest_source(good);
      scenario_count[1]++;
      if (side_fault == SideParity && fault_beat == 0) begin
        // a start with bad parity is still a start, and its cell is marked bad
        sideband = 1'b1;
      end else begin
        sideband = (side_fault != SideClean) || !good[source];
      end
      cells_expected.push_back('{tag: matched, queue: ports[matched],
                               bad: sideband || poison_beat >= 0 || crc_bad, beats: 0});
      arrived_expected.push_back('{source: matched, port: ports[matched]});
      lost = good & ~(Modules'(1) << matched);
      add_lost(x, lost, ports);
      if (sideband) begin
        add_raise(x + 7, KindCell, EvLinkSideband, (ports[matched] << ModuleWidth) | matched);
        add_charge(x + 7, LinkErrorSideband, 1);
      end else if (poison_beat >= 0) begin
        add_raise(x + 7, KindCell, EvLinkPoison, (ports[matched] << ModuleWidth) | matched);
      end else if (crc_bad) begin
        add_raise(x + 7, KindCell, EvLinkCrc, (ports[matched] << ModuleWidth) | matched);
        add_charge(x + 7, LinkErrorCrc, 1);
      end
    end else begin
      scenario_count[2]++;
      add_lost(x, good, ports);
      // beats without first outside a cell are dropped silently
      if ($urandom_range(1)) plan_side[BeatZeroOffset] = make_side(1'b1, 1'b0, source, 1'b0);
    end

    // a stray first: aligned in the next slot, which has no claims, or misaligned
    if (forced < 0 && $urandom_range(2) == 0) begin
      int offset = $urandom_range(8, 14);
      int stray = $urandom_range(Modules - 1);
      scenario_count[offset==8?3 : 4]++;
      plan_side[BeatZeroOffset+offset] = make_side(1'b1, 1'b1, stray, 1'b0);
      add_unexpected(x + offset, stray, offset != 8);
    end

    play_plan();
  endtask

  // three slots of double claims, every claim lost, and a first in every other cycle, so that
  // the lost events of each slot delay the misaligned ones and a double claim is raised
  // while its previous event still waits
  task automatic storm_scenario();
    logic [Modules-1:0] good;
    int ports[Modules];
    int start;

    while (slot_cycle != SlotCycles - 1) @(negedge clk);
    @(negedge clk);
    start = cycle_now;
    clear_plan();
    scenario_count[5]++;
    good = '0;
    while ($countones(good) < 2) good[$urandom_range(Modules-1)] = 1'b1;
    for (int t = SlotCycles; t < ScenarioCycles; t++) begin
      if ((t - BeatZeroOffset) % SlotCycles != 0) begin
        int stray = $urandom_range(Modules - 1);
        plan_side[t] = make_side(1'b1, 1'b1, stray, 1'b0);
        // an expect cycle of the third slot falls past the claims driven below
        add_unexpected(start + t, stray, 1'b1);
      end
    end
    for (int slot = 0; slot < ScenarioSlots; slot++) begin
      drive_notices(good, '0, ports);
      if (BeatZeroOffset + slot * SlotCycles <= ScenarioCycles) begin
        add_lost(start + BeatZeroOffset + slot * SlotCycles, good, ports);
      end
      for (int t = 0; t < SlotCycles; t++) begin
        int index = slot * SlotCycles + t + 1;
        link_side = plan_side[index];
        link_data = plan_data[index];
        if (t == 1) notice_valid = '0;
        if (index < ScenarioCycles) @(negedge clk);
      end
    end
  endtask

  // Every IM claims this link in three slots in a row, with ports that differ between slots.
  // The middle slot carries a cell, the others none, so their lost pulses run past the cycle
  // in which the claims of two slots later are stored.
  localparam int LatchSlots = 4;
  localparam int LatchCycles = LatchSlots * SlotCycles;

  task automatic lost_latch_scenario();
    logic [Modules-1:0] good;
    int ports[Modules];
    int first_ports[Modules];
    int start;
    int source;
    link_side_t latch_side[LatchCycles + 1];
    logic [BeatWidth-1:0] latch_data[LatchCycles + 1];
    logic [BeatWidth-1:0] beats[CellBeats];
    logic [CrcWidth-1:0] crc;

    while (slot_cycle != SlotCycles - 1) @(negedge clk);
    @(negedge clk);
    start  = cycle_now;
    good   = '1;
    source = $urandom_range(Modules - 1);
    for (int t = 0; t <= LatchCycles; t++) begin
      latch_side[t] = '0;
      latch_data[t] = {8{32'($urandom)}};
    end
    for (int b = 0; b < CellBeats; b++) beats[b] = {8{32'($urandom)}};
    crc = reference_crc(beats);
    beats[CellBeats-1][8*(CrcByte%BeatBytes)+:CrcWidth] = crc;
    for (int b = 0; b < CellBeats; b++) begin
      latch_side[BeatZeroOffset+SlotCycles+b] = make_side(1'b1, b == 0, source, 1'b0);
      latch_data[BeatZeroOffset+SlotCycles+b] = beats[b];
    end

    for (int slot = 0; slot < LatchSlots; slot++) begin
      int x = start + BeatZeroOffset + slot * SlotCycles;
      if (slot < LatchSlots - 1) begin
        drive_notices(good, '0, ports);
        for (int m = 0; m < Modules; m++) begin
          if (slot == 0) first_ports[m] = ports[m];
          // the third slot moves every port, so a pulse that reads it is caught
          if (slot == 2) begin
            ports[m] = (first_ports[m] + 1) % Ports;
            notice_port[m][LinkIndex] = PortWidth'(ports[m]);
          end
        end
        if (slot == 1) begin
          cells_expected.push_back('{tag: source, queue: ports[source], bad: 1'b0, beats: 0});
          arrived_expected.push_back('{source: source, port: ports[source]});
          add_lost(x, good & ~(Modules'(1) << source), ports);
        end else begin
          add_lost(x, good, ports);
        end
      end
      for (int t = 0; t < SlotCycles; t++) begin
        int index = slot * SlotCycles + t + 1;
        link_side = latch_side[index];
        link_data = latch_data[index];
        if (t == 1) notice_valid = '0;
        if (index < LatchCycles) @(negedge clk);
      end
    end
    scenario_count[5]++;
  endtask

  // event queue of the receiver as specified: one pending event per kind, the lowest kind
  // leaves first, and a raise of a kind that waits and does not leave is lost
  always @(negedge clk) begin
    if (rst) begin
      model_pending = '0;
      foreach (model_info[kind]) model_info[kind] = '0;
    end else if (fault_test && cycle_now > 0) begin
      int raised_at;
      logic [EventKinds-1:0] take;
      logic [EventKinds-1:0] raise;
      int lost_count;
      charge_t [MaxModules-1:0] charge;
      raised_at = cycle_now - 1;
      take = model_pending & (~model_pending + 1'b1);
      raise = '0;
      for (int kind = 0; kind < EventKinds; kind++) begin
        raise[kind] = raise_info.exists(raised_at * EventKinds + kind);
      end
      lost_count = $countones(raise & model_pending & ~take);
      dropped_total += int'(events.dropped);
      if (events.valid !== (take != '0)) begin
        fail($sformatf("cycle %0d: event valid %b, expected %b", cycle_now, events.valid, take != '0
             ));
      end else if (take != '0) begin
        event_t expected_info;
        expected_info = '0;
        for (int kind = 0; kind < EventKinds; kind++) begin
          if (take[kind]) expected_info = model_info[kind];
        end
        events_checked++;
        if (events.event_info !== expected_info) begin
          fail($sformatf(
               "cycle %0d: event %s detail %h slot %0d, expected %s detail %h slot %0d",
               cycle_now,
               events.event_info.code.name(),
               events.event_info.detail,
               events.event_info.slot,
               expected_info.code.name(),
               expected_info.detail,
               expected_info.slot
               ));
        end
      end
      if (int'(events.dropped) != lost_count) begin
        fail($sformatf(
             "cycle %0d: %0d events dropped, expected %0d", cycle_now, events.dropped, lost_count));
      end
      for (int kind = 0; kind < EventKinds; kind++) begin
        if (raise[kind] && (!model_pending[kind] || take[kind])) begin
          model_info[kind] = raise_info[raised_at*EventKinds+kind];
        end
      end
      model_pending = (model_pending & ~take) | raise;

      charge = charge_expected.exists(cycle_now) ? charge_expected[cycle_now] : '0;
      if (events.charge !== charge) begin
        fail($sformatf("cycle %0d: charge %h, expected %h", cycle_now, events.charge, charge));
      end
      if (events.resync_module !== resync_expected.exists(cycle_now)) begin
        fail($sformatf(
             "cycle %0d: resync_module %b, expected %b",
             cycle_now,
             events.resync_module,
             resync_expected.exists(
                 cycle_now
             )
             ));
      end
      if (events.resync_ports !== '0) fail("resync_ports raised");

      if (lost.valid)
        lost_seen.push_back('{source: int'(lost.source_module), port: int'(lost.port)});
      if (arrived.valid) begin
        arrived_seen.push_back('{source: int'(arrived.source_module), port: int'(arrived.port)});
      end
      if (buffer_write.valid && buffer_write.first) begin
        cells_seen.push_back('{tag: int'(buffer_write.tag), queue: int'(buffer_write.queue),
                             bad: buffer_write.bad, beats: 1});
      end else if (buffer_write.valid) begin
        if (cells_seen.size() == 0 || cells_seen[$].beats >= CellBeats) begin
          fail($sformatf("cycle %0d: buffer write outside a cell", cycle_now));
        end else begin
          cells_seen[$].beats++;
          cells_seen[$].bad |= buffer_write.bad;
        end
      end
    end
  end

  function automatic void compare_pairs(string what, pair_t seen_list[$], pair_t expected_list[$]);
    if (seen_list.size() != expected_list.size()) begin
      fail($sformatf("%0d %s pulses, expected %0d", seen_list.size(), what, expected_list.size()));
    end
    foreach (expected_list[i]) begin
      if (i >= seen_list.size()) break;
      if (seen_list[i] != expected_list[i]) begin
        fail($sformatf(
             "%s pulse %0d: IM %0d port %0d, expected IM %0d port %0d",
             what,
             i,
             seen_list[i].source,
             seen_list[i].port,
             expected_list[i].source,
             expected_list[i].port
             ));
      end
    end
  endfunction

  task automatic run_faults();
    fault_test = 1'b1;
    for (int scenario = 0; scenario < FaultScenarios; scenario++) begin
      if ($urandom_range(9) == 0) storm_scenario();
      else fault_scenario();
    end
    check_model();
    $display("tb: %0d slots with a bad notice and a double claim in the same cycle",
             both_notice_events);
    $display(
        "tb: %0d scenarios (unexpected %0d, written %0d, none %0d, aligned stray %0d, %s%0d, %s%0d)",
        FaultScenarios, scenario_count[0], scenario_count[1], scenario_count[2], scenario_count[3],
        "misaligned stray ", scenario_count[4], "storms ", scenario_count[5]);
    for (int kind = 0; kind < 6; kind++) begin
      if (scenario_count[kind] == 0) fail($sformatf("scenario kind %0d never drawn", kind));
    end
    if (dropped_total == 0) fail("no event was dropped");
  endtask

  task automatic run_bad_notice();
    fault_test = 1'b1;
    for (int scenario = 0; scenario < 24; scenario++) fault_scenario(scenario % 3);
    check_model();
    $display("tb: %0d unexpected cells after a bad notice of their IM not charged, %0d charged",
             excused_count, charged_bad_notice_count);
    if (excused_count != 8 || charged_bad_notice_count != 16) fail("scenario counts differ");
  endtask

  task automatic run_lost_latch();
    fault_test = 1'b1;
    for (int scenario = 0; scenario < 8; scenario++) lost_latch_scenario();
    check_model();
    if (lost_seen.size() != 8 * (3 * Modules - 1)) fail("lost pulses missing");
  endtask

  // lost, arrived and cell starts against the plan, once every scenario has drained
  task automatic check_model();
    link_side = '0;
    repeat (4 * SlotCycles) @(negedge clk);
    compare_pairs("lost", lost_seen, lost_expected);
    compare_pairs("arrived", arrived_seen, arrived_expected);
    if (cells_seen.size() != cells_expected.size()) begin
      fail($sformatf("%0d cells written, expected %0d", cells_seen.size(), cells_expected.size()));
    end
    foreach (cells_expected[c]) begin
      if (c >= cells_seen.size()) break;
      if (cells_seen[c].tag != cells_expected[c].tag
          || cells_seen[c].queue != cells_expected[c].queue
          || cells_seen[c].bad !== cells_expected[c].bad || cells_seen[c].beats != CellBeats) begin
        fail($sformatf(
             "cell %0d: tag %0d queue %0d bad %b beats %0d, expected %0d %0d %b",
             c,
             cells_seen[c].tag,
             cells_seen[c].queue,
             cells_seen[c].bad,
             cells_seen[c].beats,
             cells_expected[c].tag,
             cells_expected[c].queue,
             cells_expected[c].bad
             ));
      end
    end
    $display("tb: %0d raises, %0d events checked, %0d dropped, %0d cells, %0d lost pulses",
             raise_total, events_checked, dropped_total, cells_seen.size(), lost_seen.size());
    if (events_checked + dropped_total != raise_total) begin
      fail($sformatf(
           "%0d events and %0d dropped for %0d raises", events_checked, dropped_total, raise_total
           ));
    end
  endtask

  string test_name;

  initial begin
    errors = 0;
    fault_test = 1'b0;
    events_checked = 0;
    dropped_total = 0;
    raise_total = 0;
    foreach (scenario_count[kind]) scenario_count[kind] = 0;
    excused_count = 0;
    both_notice_events = 0;
    charged_bad_notice_count = 0;
    lost_pulses = 0;
    expected_lost = 0;
    notice_valid = '0;
    notice_port = '0;
    notice_parity_flip = '0;
    link_data = '0;
    link_side = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "double_claim";
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    if (test_name == "faults") begin
      run_faults();
    end else if (test_name == "bad_notice") begin
      run_bad_notice();
    end else if (test_name == "lost_latch") begin
      run_lost_latch();
    end else if (test_name == "wrong_source") begin
      for (int slot = 0; slot < Slots / 2; slot++) wrong_source_slot();
      repeat (4 * SlotCycles) @(negedge clk);
      check_starts();
    end else begin
      for (int slot = 0; slot < Slots; slot++) drive_slot(slot);
      repeat (4 * SlotCycles) @(negedge clk);
    end

    if (!fault_test && seen.size() != expected.size()) begin
      fail($sformatf("%0d double claim events, expected %0d", seen.size(), expected.size()));
    end
    foreach (expected[e]) begin
      if (e >= seen.size() || fault_test) break;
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
    if (!fault_test) begin
      $display("tb: %0d slots, %0d double claims expected, %0d seen", Slots, expected.size(),
               seen.size());
    end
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
