module akm_cell_buffer
  import akm_pkg::*;
#(
    parameter int Writers = 8,
    parameter int Readers = 8,
    parameter int Queues = 64,
    parameter int Capacity = ImCellCapacity,  // cells, even; rows per lane = Capacity/2
    parameter int TagWidth = 1,
    parameter bit OutputMode = 1'b0,  // 0: IM (reservations), 1: OM (reader skip)
    parameter int WriterPhaseOffset = 0,  // writer w has phase (w + offset) mod 8
    parameter int ReaderPhaseOffset = 0,  // reader r has phase (r + offset) mod 8
    parameter logic [3:0] IndSpace = 4'h3,  // indirect space of its counters
    localparam int QueueWidth = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int RowWidth = $clog2(Capacity / 2)
) (
    input logic clk,
    input logic rst,

    // event location and instance number within the indirect space, tied per instance
    input logic [EventLocationWidth-1:0] location,
    input logic [       ModuleWidth-1:0] instance_index,

    akm_buf_wr_if.buffer write_port[Writers],
    akm_buf_rd_if.buffer read_port[Readers],
    akm_buf_status_if.buffer status,
    akm_event_if.source events,
    akm_reg_if.slave regs
);

  localparam int RowsPerLane = Capacity / 2;
  localparam int CellWidth = RowWidth + 1;
  localparam int FreeWidth = $clog2(RowsPerLane + 1);
  localparam int QueuedWidth = $clog2(Capacity + 1);
  localparam int SlackWidth = RowWidth + 1;
  localparam int WriterWidth = (Writers > 1) ? $clog2(Writers) : 1;
  localparam int ReserveCountWidth = $clog2(Writers + 1);
  localparam int BankWidth = $clog2(Banks);
  localparam int SbeWidth = $clog2(EccWords + 1);
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(CellBeats - 1);

  if (Writers > SlotCycles || Readers > SlotCycles) begin : gen_port_error
    $error("akm_cell_buffer: at most one writer and one reader per phase");
  end
  if (Capacity % 2 != 0 || Capacity < 4) begin : gen_capacity_error
    $error("akm_cell_buffer: capacity must be even and at least 4");
  end

  // slot cycle
  logic [SlotCycleWidth-1:0] slot_cycle;
  logic [     SlotWidth-1:0] slot_number;
  /* verilator lint_off PINCONNECTEMPTY */
  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // write ports
  logic [Writers-1:0] wr_valid;
  logic [Writers-1:0] wr_first;
  logic [Writers-1:0] wr_bad;
  logic [Writers-1:0] wr_reserve;
  logic [Writers-1:0] reserve_ready;
  logic [Writers-1:0] reserve_offer;
  logic [QueueWidth-1:0] wr_queue[Writers];
  logic [BeatWidth-1:0] wr_data[Writers];
  logic [TagWidth-1:0] wr_tag[Writers];

  for (genvar writer = 0; writer < Writers; writer++) begin : gen_write_port
    assign wr_valid[writer]                 = write_port[writer].valid;
    assign wr_first[writer]                 = write_port[writer].first;
    assign wr_bad[writer]                   = write_port[writer].bad;
    assign wr_reserve[writer]               = write_port[writer].reserve;
    assign wr_queue[writer]                 = write_port[writer].queue;
    assign wr_data[writer]                  = write_port[writer].data;
    assign wr_tag[writer]                   = write_port[writer].tag;
    assign write_port[writer].reserve_ready = reserve_ready[writer];
  end

  // read ports
  logic [Readers-1:0] rd_request;
  logic [Readers-1:0] rd_grant;
  logic [QueueWidth-1:0] rd_queue[Readers];
  logic [Readers-1:0] out_valid;
  logic [Readers-1:0] out_first;
  logic [Readers-1:0] out_last;
  logic [Readers-1:0] out_bad;
  logic [BeatWidth-1:0] out_data[Readers];
  logic [TagWidth-1:0] out_tag[Readers];

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_read_port
    assign rd_request[reader]      = read_port[reader].request;
    assign rd_queue[reader]        = read_port[reader].queue;
    assign read_port[reader].grant = rd_grant[reader];
    assign read_port[reader].valid = out_valid[reader];
    assign read_port[reader].first = out_first[reader];
    assign read_port[reader].last  = out_last[reader];
    assign read_port[reader].data  = out_data[reader];
    assign read_port[reader].bad   = out_bad[reader];
    assign read_port[reader].tag   = out_tag[reader];
  end

  // beat index of every writer and reader
  logic [BeatIndexWidth-1:0] wr_beat[Writers];
  logic [BeatIndexWidth-1:0] rd_beat[Readers];
  logic [Writers-1:0] wr_at_start;
  logic [Readers-1:0] rd_at_start;
  logic [Readers-1:0] rd_at_end;

  for (genvar writer = 0; writer < Writers; writer++) begin : gen_writer_beat
    assign wr_beat[writer] = beat_index(slot_cycle, (writer + WriterPhaseOffset) % SlotCycles);
    assign wr_at_start[writer] = (wr_beat[writer] == '0);
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_reader_beat
    assign rd_beat[reader] = beat_index(slot_cycle, (reader + ReaderPhaseOffset) % SlotCycles);
    assign rd_at_start[reader] = (rd_beat[reader] == '0);
    assign rd_at_end[reader] = (rd_beat[reader] == LastBeat);
  end

  // the writer and the reader at beat 0 share the phase of this slot cycle
  logic start_valid;
  logic [QueueWidth-1:0] start_queue;
  logic [TagWidth-1:0] start_tag;
  logic head_request;
  logic [QueueWidth-1:0] head_queue;

  always_comb begin
    start_valid = 1'b0;
    start_queue = '0;
    start_tag   = '0;
    for (int writer = 0; writer < Writers; writer++) begin
      if (wr_at_start[writer]) begin
        start_valid = wr_valid[writer] && wr_first[writer] && !rst;
        start_queue = wr_queue[writer];
        start_tag   = wr_tag[writer];
      end
    end
  end

  always_comb begin
    head_request = 1'b0;
    head_queue   = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      if (rd_at_start[reader]) begin
        head_request = rd_request[reader] && !rst;
        head_queue   = rd_queue[reader];
      end
    end
  end

  // free lists
  logic [FreeWidth-1:0] free_count[2];
  logic [RowWidth-1:0] free_head[2];
  logic [1:0] free_empty;
  logic [1:0] free_pop;
  logic [1:0] free_push;
  logic free_valid;
  logic [CellWidth-1:0] free_cell;
  logic free_owned;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_free_list
    akm_cell_buffer_free_list #(
        .Rows(RowsPerLane)
    ) u_free_list (
        .clk     (clk),
        .rst     (rst),
        .pop     (free_pop[lane]),
        .push    (free_push[lane]),
        .push_row(free_cell[RowWidth-1:0]),
        .head_row(free_head[lane]),
        .empty   (free_empty[lane]),
        .count   (free_count[lane])
    );
  end

  // queue lists
  logic alloc_lane;
  logic [RowWidth-1:0] alloc_row;
  logic alloc_ok;
  logic [CellWidth-1:0] alloc_cell;
  logic enqueue;
  logic dequeue;
  logic head_valid;
  logic [CellWidth-1:0] head_cell;
  logic [QueuedWidth-1:0] queued_count;
  logic start_queue_in_range;

  if ((1 << QueueWidth) == Queues) begin : gen_full_range
    assign start_queue_in_range = 1'b1;
  end else begin : gen_part_range
    assign start_queue_in_range = (start_queue < QueueWidth'(Queues));
  end

  akm_cell_buffer_lists #(
      .Queues     (Queues),
      .RowsPerLane(RowsPerLane)
  ) u_lists (
      .clk          (clk),
      .rst          (rst),
      .enqueue      (enqueue),
      .enqueue_queue(start_queue),
      .enqueue_cell (alloc_cell),
      .lookup_queue (head_queue),
      .lookup_valid (head_valid),
      .lookup_cell  (head_cell),
      .dequeue      (dequeue),
      .queued_count (queued_count)
  );

  // grant and lane choice
  logic head_lane;
  logic read_ok;
  logic empty_read;
  logic prefer_lane;
  logic alloc_owned;

  assign head_lane   = head_cell[RowWidth];
  assign prefer_lane = (free_count[1] > free_count[0]);

  if (OutputMode) begin : gen_reader_skip
    logic forced_full;

    assign forced_full = free_empty[~head_lane];
    assign read_ok    = head_request && head_valid && !(start_valid && forced_full);
    assign empty_read = 1'b0;
  end else begin : gen_reader_always
    assign read_ok    = head_request && head_valid;
    assign empty_read = head_request && !head_valid;
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_grant
    if (OutputMode) begin : gen_skip
      assign rd_grant[reader] = rd_at_start[reader] && rd_request[reader] && read_ok;
    end else begin : gen_always
      assign rd_grant[reader] = rd_at_start[reader] && rd_request[reader] && !rst;
    end
  end

  assign alloc_lane = read_ok ? ~head_lane : prefer_lane;
  assign alloc_row  = free_head[alloc_lane];
  assign alloc_ok   = start_valid && start_queue_in_range && !free_empty[alloc_lane];
  assign alloc_cell = {alloc_lane, alloc_row};
  assign enqueue    = alloc_ok;
  assign dequeue    = read_ok;

  assign free_pop[0] = alloc_ok && !alloc_lane;
  assign free_pop[1] = alloc_ok && alloc_lane;

  // writer state
  logic [Writers-1:0] wr_active;
  logic [Writers-1:0] wr_active_next;
  logic [CellWidth-1:0] wr_cell[Writers];
  logic [Writers-1:0] wr_writing;
  logic [CellWidth-1:0] wr_cell_now[Writers];

  for (genvar writer = 0; writer < Writers; writer++) begin : gen_writer
    // The next state is written out in full, so that no branch leaves the
    // register to an unknown default in the synthesized reference.
    assign wr_active_next[writer] = wr_at_start[writer] ? alloc_ok
        : wr_active[writer] && (wr_beat[writer] != LastBeat);

    always_ff @(posedge clk) begin
      if (rst) begin
        wr_active[writer] <= 1'b0;
        wr_cell[writer]   <= '0;
      end else begin
        wr_active[writer] <= wr_active_next[writer];
        if (wr_at_start[writer]) wr_cell[writer] <= alloc_cell;
      end
    end

    assign wr_writing[writer] = wr_at_start[writer] ? alloc_ok
        : wr_active[writer] && wr_valid[writer];
    assign wr_cell_now[writer] = wr_at_start[writer] ? alloc_cell : wr_cell[writer];
  end

  // reader state
  logic [Readers-1:0] rd_active;
  logic [Readers-1:0] rd_phantom;
  logic [Readers-1:0] rd_active_next;
  logic [Readers-1:0] rd_phantom_next;
  logic [CellWidth-1:0] rd_cell[Readers];
  logic [Readers-1:0] rd_reading;
  logic [Readers-1:0] rd_phantom_now;
  logic [CellWidth-1:0] rd_cell_now[Readers];

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_reader
    assign rd_active_next[reader] = rd_at_start[reader] ? read_ok
        : rd_active[reader] && !rd_at_end[reader];
    assign rd_phantom_next[reader] = rd_at_start[reader] ? empty_read
        : rd_phantom[reader] && !rd_at_end[reader];

    always_ff @(posedge clk) begin
      if (rst) begin
        rd_active[reader]  <= 1'b0;
        rd_phantom[reader] <= 1'b0;
        rd_cell[reader]    <= '0;
      end else begin
        rd_active[reader]  <= rd_active_next[reader];
        rd_phantom[reader] <= rd_phantom_next[reader];
        if (rd_at_start[reader]) rd_cell[reader] <= head_cell;
      end
    end

    assign rd_reading[reader]     = rd_at_start[reader] ? read_ok : rd_active[reader];
    assign rd_phantom_now[reader] = rd_at_start[reader] ? empty_read : rd_phantom[reader];
    assign rd_cell_now[reader]    = rd_at_start[reader] ? head_cell : rd_cell[reader];
  end

  // freeing at the last beat
  always_comb begin
    free_valid = 1'b0;
    free_cell  = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      if (rd_at_end[reader]) begin
        free_valid = rd_active[reader];
        free_cell  = rd_cell[reader];
      end
    end
  end

  // ownership map, bad marks and tags
  logic [RowsPerLane-1:0] owned[2];
  logic [RowsPerLane-1:0] bad_mark[2];
  logic [TagWidth-1:0] cell_tag[2][RowsPerLane];
  logic double_alloc;
  logic double_free;

  assign alloc_owned  = owned[alloc_lane][alloc_row];
  assign free_owned   = owned[free_cell[RowWidth]][free_cell[RowWidth-1:0]];
  assign double_alloc = alloc_ok && alloc_owned;
  assign double_free  = free_valid && !free_owned;

  // a double free is not pushed, so the free list never holds a row twice
  assign free_push[0] = free_valid && free_owned && !free_cell[RowWidth];
  assign free_push[1] = free_valid && free_owned && free_cell[RowWidth];

  always_ff @(posedge clk) begin
    if (rst) begin
      owned[0] <= '0;
      owned[1] <= '0;
    end else begin
      if (free_valid) owned[free_cell[RowWidth]][free_cell[RowWidth-1:0]] <= 1'b0;
      if (alloc_ok) owned[alloc_lane][alloc_row] <= 1'b1;
    end
  end

  logic [RowsPerLane-1:0] bad_set[2];

  always_comb begin
    bad_set[0] = '0;
    bad_set[1] = '0;
    for (int writer = 0; writer < Writers; writer++) begin
      if (wr_writing[writer] && wr_bad[writer]) begin
        bad_set[wr_cell_now[writer][RowWidth]][wr_cell_now[writer][RowWidth-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      bad_mark[0] <= '0;
      bad_mark[1] <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int row = 0; row < RowsPerLane; row++) begin
          if (alloc_ok && alloc_lane == lane[0] && alloc_row == RowWidth'(row)) begin
            bad_mark[lane][row] <= bad_set[lane][row];
          end else begin
            bad_mark[lane][row] <= bad_mark[lane][row] | bad_set[lane][row];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int row = 0; row < RowsPerLane; row++) cell_tag[lane][row] <= '0;
      end
    end else if (alloc_ok) begin
      cell_tag[alloc_lane][alloc_row] <= start_tag;
    end
  end

  // reservations
  logic [SlackWidth-1:0] unreserved[2];
  logic [SlackWidth-1:0] unreserved_base[2];
  logic [SlackWidth-1:0] unreserved_next[2];
  logic [SlackWidth-1:0] slack_base;
  logic [SlackWidth-1:0] slack_next;
  logic [ReserveCountWidth-1:0] reserve_count;
  logic start_consumes;
  logic [WriterWidth-1:0] offer_pointer;
  logic [WriterWidth-1:0] offer_pointer_next;

  // the reset value already offers rows, so a writer can reserve in the first cycle after reset
  localparam logic [Writers-1:0] ResetOffer = OutputMode ? '0
      : (RowsPerLane >= Writers) ? '1 : Writers'(1);

  if (OutputMode) begin : gen_no_reserve
    logic unused_reserve;

    assign unused_reserve = ^wr_reserve;
    assign reserve_count  = '0;
    assign start_consumes = 1'b0;
  end else begin : gen_reserve
    always_comb begin
      reserve_count = '0;
      for (int writer = 0; writer < Writers; writer++) begin
        reserve_count += ReserveCountWidth'(wr_reserve[writer] && reserve_ready[writer]);
      end
    end
    assign start_consumes = start_valid;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_unreserved
    assign unreserved_base[lane] = unreserved[lane]
        + SlackWidth'(free_push[lane]) - SlackWidth'(free_pop[lane])
        + SlackWidth'(start_consumes);
    assign unreserved_next[lane] = unreserved_base[lane] - SlackWidth'(reserve_count);
  end

  // Reservations take the same count from both lanes and are known late, so
  // the smaller lane is chosen before they are subtracted.
  assign slack_base = (unreserved_base[0] < unreserved_base[1]) ? unreserved_base[0]
      : unreserved_base[1];
  assign slack_next = slack_base - SlackWidth'(reserve_count);
  assign offer_pointer_next = (offer_pointer == WriterWidth'(Writers - 1)) ? '0
      : offer_pointer + 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      unreserved[0] <= SlackWidth'(RowsPerLane);
      unreserved[1] <= SlackWidth'(RowsPerLane);
      offer_pointer <= '0;
      reserve_offer <= ResetOffer;
      status.free_rows_min <= SlackWidth'(RowsPerLane);
    end else begin
      unreserved[0] <= unreserved_next[0];
      unreserved[1] <= unreserved_next[1];
      offer_pointer <= offer_pointer_next;
      status.free_rows_min <= slack_next;
      for (int writer = 0; writer < Writers; writer++) begin
        reserve_offer[writer] <= !OutputMode
            && ((slack_next >= SlackWidth'(Writers))
                || ((slack_next != '0) && (offer_pointer_next == WriterWidth'(writer))));
      end
    end
  end

  assign reserve_ready = rst ? '0 : reserve_offer;

  // bank ports
  logic [BankWordWidth-1:0] beat_word[CellBeats];
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0] bank_read;
  logic [RowWidth-1:0] bank_write_row[Banks];
  logic [RowWidth-1:0] bank_read_row[Banks];
  logic [BankWordWidth-1:0] bank_data[Banks];

  for (genvar beat = 0; beat < CellBeats; beat++) begin : gen_beat
    logic [BeatWidth-1:0] beat_data;

    always_comb begin
      beat_data = '0;
      for (int writer = 0; writer < Writers; writer++) begin
        if (wr_beat[writer] == BeatIndexWidth'(beat)) beat_data = wr_data[writer];
      end
    end

    akm_secded_enc u_encoder (
        .data(beat_data),
        .word(beat_word[beat])
    );
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    localparam int Beat = bank / 2;
    localparam int Lane = bank % 2;

    always_comb begin
      bank_write[bank]     = 1'b0;
      bank_write_row[bank] = '0;
      for (int writer = 0; writer < Writers; writer++) begin
        if (wr_writing[writer] && wr_beat[writer] == BeatIndexWidth'(Beat)
            && wr_cell_now[writer][RowWidth] == Lane[0]) begin
          bank_write[bank]     = 1'b1;
          bank_write_row[bank] = wr_cell_now[writer][RowWidth-1:0];
        end
      end
    end

    always_comb begin
      bank_read[bank]     = 1'b0;
      bank_read_row[bank] = '0;
      for (int reader = 0; reader < Readers; reader++) begin
        if (rd_reading[reader] && rd_beat[reader] == BeatIndexWidth'(Beat)
            && rd_cell_now[reader][RowWidth] == Lane[0]) begin
          bank_read[bank]     = 1'b1;
          bank_read_row[bank] = rd_cell_now[reader][RowWidth-1:0];
        end
      end
    end

    akm_sram_sp #(
        .Depth(RowsPerLane),
        .Width(BankWordWidth)
    ) u_ram (
        .clk       (clk),
        .enable    (bank_write[bank] || bank_read[bank]),
        .write     (bank_write[bank]),
        .address   (bank_write[bank] ? bank_write_row[bank] : bank_read_row[bank]),
        .write_data(beat_word[Beat]),
        .read_data (bank_data[bank])
    );
  end

  // read pipeline
  logic [Readers-1:0] stage_valid;
  logic [Readers-1:0] stage_phantom;
  logic [Readers-1:0] stage_first;
  logic [Readers-1:0] stage_last;
  logic [BankWidth-1:0] stage_bank[Readers];
  logic [CellWidth-1:0] stage_cell[Readers];
  logic [SbeWidth-1:0] sbe_count[Readers];
  logic [Readers-1:0] dbe_cell;
  logic [CellWidth-1:0] ecc_cell[Readers];

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_read_stage
    logic stage_bad;
    logic [TagWidth-1:0] stage_tag;

    always_ff @(posedge clk) begin
      if (rst) begin
        stage_valid[reader]   <= 1'b0;
        stage_phantom[reader] <= 1'b0;
        stage_first[reader]   <= 1'b0;
        stage_last[reader]    <= 1'b0;
        stage_bank[reader]    <= '0;
        stage_cell[reader]    <= '0;
      end else begin
        stage_valid[reader]   <= rd_reading[reader] || rd_phantom_now[reader];
        stage_phantom[reader] <= rd_phantom_now[reader];
        stage_first[reader]   <= rd_at_start[reader];
        stage_last[reader]    <= rd_at_end[reader];
        stage_bank[reader]    <= {rd_beat[reader], rd_cell_now[reader][RowWidth]};
        stage_cell[reader]    <= rd_cell_now[reader];
      end
    end

    assign stage_bad = bad_mark[stage_cell[reader][RowWidth]][stage_cell[reader][RowWidth-1:0]];
    assign stage_tag = cell_tag[stage_cell[reader][RowWidth]][stage_cell[reader][RowWidth-1:0]];

    akm_cell_buffer_read_stage #(
        .TagWidth (TagWidth),
        .CellWidth(CellWidth)
    ) u_read_stage (
        .clk         (clk),
        .rst         (rst),
        .bank_data   (bank_data),
        .read_valid  (stage_valid[reader]),
        .read_phantom(stage_phantom[reader]),
        .read_first  (stage_first[reader]),
        .read_last   (stage_last[reader]),
        .read_bank   (stage_bank[reader]),
        .read_cell   (stage_cell[reader]),
        .cell_bad    (stage_bad),
        .cell_tag    (stage_tag),
        .out_valid   (out_valid[reader]),
        .out_first   (out_first[reader]),
        .out_last    (out_last[reader]),
        .out_data    (out_data[reader]),
        .out_bad     (out_bad[reader]),
        .out_tag     (out_tag[reader]),
        .sbe_count   (sbe_count[reader]),
        .dbe_cell    (dbe_cell[reader]),
        .out_cell    (ecc_cell[reader])
    );
  end

  // events, counters and register access
  logic                    event_valid;
  logic [DroppedWidth-1:0] event_dropped;
  logic                    unused_write_data;

  assign unused_write_data = ^regs.req_wdata;

  akm_cell_buffer_monitor #(
      .Readers    (Readers),
      .Capacity   (Capacity),
      .CellWidth  (CellWidth),
      .QueueWidth (QueueWidth),
      .FreeWidth  (FreeWidth),
      .QueuedWidth(QueuedWidth),
      .IndSpace   (IndSpace)
  ) u_monitor (
      .clk           (clk),
      .rst           (rst),
      .location      (location),
      .instance_index(instance_index),
      .slot_number   (slot_number),
      .double_alloc  (double_alloc),
      .alloc_cell    (alloc_cell),
      .double_free   (double_free),
      .free_cell     (free_cell),
      .empty_read    (empty_read),
      .empty_queue   (head_queue),
      .sbe_count     (sbe_count),
      .dbe_cell      (dbe_cell),
      .ecc_cell      (ecc_cell),
      .free_count    (free_count),
      .queued_count  (queued_count),
      .reading       (rd_active),
      .req_valid     (regs.req_valid),
      .req_write     (regs.req_write),
      .req_addr      (regs.req_addr),
      .rsp_valid     (regs.rsp_valid),
      .rsp_rdata     (regs.rsp_rdata),
      .rsp_error     (regs.rsp_error),
      .event_valid   (event_valid),
      .event_info    (events.event_info),
      .event_dropped (event_dropped)
  );

  assign events.valid   = event_valid;
  assign events.dropped = event_dropped;

endmodule
