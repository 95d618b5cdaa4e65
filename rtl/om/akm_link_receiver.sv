module akm_link_receiver
  import akm_pkg::*;
  import akm_crc32_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Ports = 8,
    parameter int Links = 8,
    parameter int LinkIndex = 0
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    akm_link_if.rx               link,
    akm_notice_if.om             notices     [Modules],
    akm_buf_wr_if.writer         buffer_write,
    akm_credit_event_if.producer lost,
    akm_credit_event_if.producer arrived,
    akm_event_if.source          events
);

  localparam int QueueWidth = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int WriterPhase = om_writer_phase(LinkIndex);
  // the cell lands in the slot after its notice
  localparam bit LateCell = (LinkIndex + ImToOmLatency >= SlotCycles);
  localparam int Entries = 2;
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(CellBeats - 1);

  if (LinkIndex >= Links) begin : g_link_index_check
    $error("LinkIndex %0d is outside the %0d links", LinkIndex, Links);
  end

  if (!LateCell && WriterPhase <= NoticeReceiveCycle) begin : g_notice_timing_check
    $error("link %0d takes beat 0 before its notices are stored", LinkIndex);
  end

  logic [EventLocationWidth-1:0] location;

  assign location = EventLocationWidth'(LinkIndex * MaxModules) + EventLocationWidth'(module_index);

  typedef logic [Modules-1:0] module_mask_t;
  typedef logic [Modules-1:0][PortWidth-1:0] module_port_t;

  logic [SlotCycleWidth-1:0] slot_cycle;
  logic [     SlotWidth-1:0] slot_number;
  logic                      slot_last;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  logic unused_timer;
  assign unused_timer = ^{slot_number[SlotWidth-1:1], slot_last};

  // notices of this link, from the om input register
  logic         notice_cycle;
  module_mask_t notice_parity_bad;
  module_mask_t claim_now;
  module_port_t claim_port_now;

  assign notice_cycle = (slot_cycle == SlotCycleWidth'(NoticeReceiveCycle));

  for (genvar source = 0; source < Modules; source++) begin : g_notice
    assign notice_parity_bad[source] =
        ^{notices[source].valid, notices[source].port, notices[source].parity};
    assign claim_now[source] = !notice_parity_bad[source] && notices[source].valid[LinkIndex];
    assign claim_port_now[source] = notices[source].port[LinkIndex];
  end

  // expectations of two slots, indexed by the notice's slot number
  module_mask_t claim_mask[Entries];
  module_port_t claim_port[Entries];
  module_mask_t notice_bad[Entries];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int entry = 0; entry < Entries; entry++) begin
        claim_mask[entry] <= '0;
        claim_port[entry] <= '0;
        notice_bad[entry] <= '0;
      end
    end else if (notice_cycle) begin
      claim_mask[slot_number[0]] <= claim_now;
      claim_port[slot_number[0]] <= claim_port_now;
      notice_bad[slot_number[0]] <= notice_parity_bad;
    end
  end

  // link register
  logic       [BeatWidth-1:0] link_data;
  link_side_t                 link_side;

  always_ff @(posedge clk) begin
    link_data <= link.data;
  end

  always_ff @(posedge clk) begin
    if (rst) link_side <= '0;
    else link_side <= link.side;
  end

  logic side_parity_bad;
  logic side_start;

  assign side_parity_bad = (link_side_parity(link_side) != link_side.parity);
  assign side_start      = link_side.valid && link_side.first;

  // cell state
  logic                              cell_active;
  logic         [   ModuleWidth-1:0] cell_source;
  logic                              cell_sideband_bad;
  logic                              cell_poison;
  logic         [     PortWidth-1:0] cell_port;
  logic         [      CrcWidth-1:0] cell_crc;
  logic                              beat_sideband_bad;
  logic                              beat_poison;
  logic                              last_beat;
  logic                              crc_bad;
  logic                              write_valid;

  // beat-0 cycle of this link: match the cell against the notices
  logic         [BeatIndexWidth-1:0] write_beat;
  logic                              expect_cycle;
  logic                              expect_entry;
  module_mask_t                      expect_mask;
  module_port_t                      expect_port;
  logic                              source_claimed;
  logic         [   ModuleWidth-1:0] lowest_claim;
  logic         [   ModuleWidth-1:0] match_source;
  logic         [     PortWidth-1:0] match_port;
  logic                              accept;
  logic                              unexpected;
  logic                              misaligned;
  module_mask_t                      expect_bad;
  logic                              source_notice_bad;
  logic                              unexpected_charged;
  module_mask_t                      lost_new;

  assign write_beat   = beat_index(slot_cycle, WriterPhase);
  assign expect_cycle = (write_beat == '0);
  assign expect_entry = slot_number[0] ^ LateCell;
  assign expect_mask  = claim_mask[expect_entry];
  assign expect_port  = claim_port[expect_entry];
  assign expect_bad   = notice_bad[expect_entry];

  always_comb begin
    source_claimed = 1'b0;
    lowest_claim   = '0;
    for (int source = Modules - 1; source >= 0; source--) begin
      if (expect_mask[source]) lowest_claim = ModuleWidth'(source);
      if (expect_mask[source] && (int'(link_side.source) == source)) source_claimed = 1'b1;
    end
  end

  // the notice names the pair, the sideband only has to agree with it
  assign match_source = source_claimed ? link_side.source : lowest_claim;

  // select over the modules that exist, as the source field is wider than the array
  always_comb begin
    match_port = '0;
    for (int source = 0; source < Modules; source++) begin
      if (int'(match_source) == source) match_port = expect_port[source];
    end
  end

  assign accept = expect_cycle && side_start && (expect_mask != '0);
  assign unexpected = expect_cycle && side_start && (expect_mask == '0);
  assign misaligned = !expect_cycle && side_start && !cell_active;

  // a cell whose own notice failed parity shows a notice fault, not a fault of this cm
  always_comb begin
    source_notice_bad = 1'b0;
    for (int source = 0; source < Modules; source++) begin
      if (int'(link_side.source) == source) source_notice_bad = expect_bad[source];
    end
  end

  assign unexpected_charged = (unexpected && !(source_notice_bad && !side_parity_bad))
      || misaligned;
  assign lost_new     = expect_cycle
      ? (expect_mask & ~(accept ? module_mask_t'(1) << match_source : '0)) : '0;

  // cell in progress, beats 1 to 7
  assign write_valid = accept || cell_active;
  assign beat_sideband_bad = side_parity_bad || (accept ? !source_claimed
      : (!link_side.valid || link_side.first || (link_side.source != cell_source)));
  assign beat_poison = link_side.valid && link_side.poison;
  assign last_beat = cell_active && (write_beat == LastBeat);
  assign crc_bad = last_beat && (crc32_result(
      crc32_last_beat(cell_crc, link_data[CrcLastBeatWidth-1:0])
  ) != link_data[CrcFieldLsb+:CrcWidth]);

  always_ff @(posedge clk) begin
    if (rst) begin
      cell_active       <= 1'b0;
      cell_source       <= '0;
      cell_port         <= '0;
      cell_sideband_bad <= 1'b0;
      cell_poison       <= 1'b0;
    end else if (accept) begin
      cell_active       <= 1'b1;
      cell_source       <= match_source;
      cell_port         <= match_port;
      cell_sideband_bad <= beat_sideband_bad;
      cell_poison       <= beat_poison;
    end else if (cell_active) begin
      cell_active       <= !last_beat;
      cell_sideband_bad <= cell_sideband_bad || beat_sideband_bad;
      cell_poison       <= cell_poison || beat_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) cell_crc <= crc32_beat(accept ? CrcInit : cell_crc, link_data);
  end

  // buffer write at the writer phase
  assign buffer_write.valid   = write_valid;
  assign buffer_write.first   = accept;
  assign buffer_write.queue   = QueueWidth'(accept ? match_port : cell_port);
  assign buffer_write.data    = link_data;
  assign buffer_write.bad     = write_valid && (beat_sideband_bad || beat_poison || crc_bad);
  assign buffer_write.tag     = accept ? match_source : cell_source;
  assign buffer_write.reserve = 1'b0;

  logic unused_reserve;
  assign unused_reserve = buffer_write.reserve_ready;

  // arrivals for the pair occupancy, one cycle after the beat-0 write
  always_ff @(posedge clk) begin
    if (rst) begin
      arrived.valid         <= 1'b0;
      arrived.port          <= '0;
      arrived.source_module <= '0;
    end else begin
      arrived.valid         <= accept;
      arrived.port          <= match_port;
      arrived.source_module <= match_source;
    end
  end

  // lost cells return their credits one per cycle
  module_mask_t                   lost_pending;
  module_port_t                   lost_port;
  logic         [ModuleWidth-1:0] lost_pick;
  module_mask_t                   lost_taken;

  always_comb begin
    lost_pick = '0;
    for (int source = Modules - 1; source >= 0; source--) begin
      if (lost_pending[source]) lost_pick = ModuleWidth'(source);
    end
  end

  assign lost_taken = (lost_pending != '0) ? module_mask_t'(1) << lost_pick : '0;
  assign lost.valid = (lost_pending != '0);
  always_comb begin
    lost.port = '0;
    for (int source = 0; source < Modules; source++) begin
      if (int'(lost_pick) == source) lost.port = lost_port[source];
    end
  end

  assign lost.source_module = lost_pick;

  always_ff @(posedge clk) begin
    if (rst) begin
      lost_pending <= '0;
      lost_port    <= '0;
    end else begin
      lost_pending <= (lost_pending & ~lost_taken) | lost_new;
      for (int source = 0; source < Modules; source++) begin
        if (lost_new[source]) lost_port[source] <= expect_port[source];
      end
    end
  end

  // events, one pending register per kind, sent by fixed priority
  localparam int EventKinds = 5;
  localparam int KindCell = 0;
  localparam int KindLost = 1;
  localparam int KindUnexpected = 2;
  localparam int KindDoubleClaim = 3;
  localparam int KindNoticeParity = 4;

  logic   [       EventKinds-1:0] kind_raise;
  event_t [       EventKinds-1:0] kind_event;
  logic   [       EventKinds-1:0] kind_pending;
  event_t [       EventKinds-1:0] kind_info;
  logic   [       EventKinds-1:0] kind_take;
  logic                           cell_bad_event;
  logic                           cell_sideband;
  logic                           cell_poisoned;
  logic   [$clog2(Modules+1)-1:0] claim_count;
  logic   [$clog2(Modules+1)-1:0] lost_count;

  assign cell_sideband  = cell_sideband_bad || beat_sideband_bad;
  assign cell_poisoned  = cell_poison || beat_poison;
  assign cell_bad_event = last_beat && (cell_sideband || cell_poisoned || crc_bad);

  always_comb begin
    claim_count = '0;
    lost_count  = '0;
    for (int source = 0; source < Modules; source++) begin
      claim_count = claim_count + $bits(claim_count)'(claim_now[source]);
      lost_count  = lost_count + $bits(lost_count)'(lost_new[source]);
    end
  end

  // charges of this link's cm, at most one kind in a cycle, reported in the next cycle
  charge_t [MaxModules-1:0] link_charge;

  always_comb begin
    link_charge = '0;
    if (cell_bad_event && cell_sideband) begin
      link_charge[LinkIndex].link_kind = LinkErrorSideband;
      link_charge[LinkIndex].link      = ChargeWidth'(1);
    end else if (cell_bad_event && !cell_poisoned) begin
      link_charge[LinkIndex].link_kind = LinkErrorCrc;
      link_charge[LinkIndex].link      = ChargeWidth'(1);
    end else if (lost_new != '0) begin
      link_charge[LinkIndex].link_kind = LinkErrorLost;
      link_charge[LinkIndex].link      = ChargeWidth'(lost_count);
    end else if (unexpected_charged) begin
      link_charge[LinkIndex].link_kind = LinkErrorUnexpected;
      link_charge[LinkIndex].link      = ChargeWidth'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) events.charge <= '0;
    else events.charge <= link_charge;
  end

  // an unexpected cell requests a resync of every port of this om, apart from its event
  always_ff @(posedge clk) begin
    if (rst) events.resync_module <= 1'b0;
    else events.resync_module <= unexpected || misaligned;
  end

  assign events.resync_ports = '0;

  always_comb begin
    kind_raise[KindCell]          = cell_bad_event;
    kind_event[KindCell].location = location;
    kind_event[KindCell].slot     = slot_number;
    kind_event[KindCell].detail   = EventDetailWidth'({cell_port, cell_source});
    if (cell_sideband) kind_event[KindCell].code = EvLinkSideband;
    else if (cell_poisoned) kind_event[KindCell].code = EvLinkPoison;
    else kind_event[KindCell].code = EvLinkCrc;

    kind_raise[KindLost] = (lost_new != '0);
    kind_event[KindLost].code = EvLinkLost;
    kind_event[KindLost].location = location;
    kind_event[KindLost].slot = slot_number;
    kind_event[KindLost].detail = EventDetailWidth'(lost_new);

    kind_raise[KindUnexpected] = unexpected || misaligned;
    kind_event[KindUnexpected].code = EvLinkUnexpected;
    kind_event[KindUnexpected].location = location;
    kind_event[KindUnexpected].slot = slot_number;
    kind_event[KindUnexpected].detail = EventDetailWidth'(link_side.source);
    kind_event[KindUnexpected].detail[8] = misaligned;

    kind_raise[KindDoubleClaim] = notice_cycle && (claim_count > 1);
    kind_event[KindDoubleClaim].code = EvNoticeParity;
    kind_event[KindDoubleClaim].location = location;
    kind_event[KindDoubleClaim].slot = slot_number;
    kind_event[KindDoubleClaim].detail = EventDetailWidth'(claim_now);
    kind_event[KindDoubleClaim].detail[8] = 1'b1;

    // every receiver sees the same notices, so only link 0 reports their parity
    kind_raise[KindNoticeParity] = (LinkIndex == 0) && notice_cycle && (notice_parity_bad != '0);
    kind_event[KindNoticeParity].code = EvNoticeParity;
    kind_event[KindNoticeParity].location = location;
    kind_event[KindNoticeParity].slot = slot_number;
    kind_event[KindNoticeParity].detail = EventDetailWidth'(notice_parity_bad);
  end

  // lowest kind first
  localparam int KindLostWidth = $clog2(EventKinds + 1);

  logic [   EventKinds-1:0] kind_lost;
  logic [KindLostWidth-1:0] kind_lost_count;

  assign kind_take = kind_pending & (~kind_pending + EventKinds'(1));
  assign kind_lost = kind_raise & kind_pending & ~kind_take;

  always_comb begin
    kind_lost_count = '0;
    for (int kind = 0; kind < EventKinds; kind++) begin
      kind_lost_count = kind_lost_count + KindLostWidth'(kind_lost[kind]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      kind_pending   <= '0;
      events.valid   <= 1'b0;
      events.dropped <= '0;
    end else begin
      kind_pending   <= (kind_pending & ~kind_take) | kind_raise;
      events.valid   <= (kind_take != '0);
      events.dropped <= DroppedWidth'(kind_lost_count);
    end
  end

  // a raise while the kind still waits is lost, and the waiting event stays
  always_ff @(posedge clk) begin
    for (int kind = 0; kind < EventKinds; kind++) begin
      if (!kind_pending[kind] || kind_take[kind]) begin
        kind_info[kind] <= kind_event[kind];
      end
      if (kind_take[kind]) events.event_info <= kind_info[kind];
    end
  end

endmodule
