module akm_ingress_port
  import akm_pkg::*;
  import akm_crc32_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Ports = 8,
    parameter int PortIndex = 0
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BeatWidth-1:0] s_axis_tdata,
    input  logic                 s_axis_tlast,

    akm_buf_wr_if.writer buffer_write,
    akm_admit_if.port    admit,
    akm_event_if.source  events,
    akm_reg_if.slave     regs
);

  if (PortIndex >= Ports) begin : g_index_check
    $error("port %0d is outside the module", PortIndex);
  end

  localparam int StagingCells = 2;
  localparam int EventQueueDepth = 2;
  localparam int VoqSpan = 2 ** VoqWidth;

  // counter items
  localparam int CountAccepted = 0;
  localparam int CountFraming = 1;
  localparam int CountParity = 2;
  localparam int CountCrc = 3;
  localparam int CountDestination = 4;
  localparam int CountLimit = 5;
  localparam int Counters = 6;

  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(CellBeats - 1);

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [CellBeats-1:0] beat_mask_t;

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
  assign unused_timer = slot_last;

  // fabric port and event location
  logic [   FabricPortWidth-1:0] fabric_port;
  logic [EventLocationWidth-1:0] location;

  assign fabric_port = FabricPortWidth'(module_index * Ports + PortIndex);
  assign location    = EventLocationWidth'(fabric_port);

  // staging storage and occupancy
  beat_t                           staging               [StagingCells] [CellBeats];
  beat_mask_t [  StagingCells-1:0] occupied;

  // fill side
  logic                            in_cell;
  logic                            hunting;
  logic                            fill_slot;
  logic       [BeatIndexWidth-1:0] fill_beat;
  logic       [      CrcWidth-1:0] fill_crc;
  logic                            fill_parity_bad;
  logic                            fill_destination_bad;
  logic       [      VoqWidth-1:0] fill_voq;
  logic       [              15:0] fill_header;

  // check stage, one cycle after the last beat
  logic                            check_valid;
  logic                            check_slot;
  logic                            check_framing_bad;
  logic                            check_parity_bad;
  logic                            check_destination_bad;
  logic       [      CrcWidth-1:0] check_crc;
  logic       [      CrcWidth-1:0] check_field;
  logic       [      VoqWidth-1:0] check_voq;
  logic       [              15:0] check_header;
  beat_mask_t                      check_mask;

  // good cells waiting for admission, oldest at head_slot
  logic       [  StagingCells-1:0] waiting;
  logic       [      VoqWidth-1:0] waiting_voq           [StagingCells];
  logic                            head_slot;

  // admitted cell waiting for its beat-0 cycle, and the cell being written
  logic                            pending_valid;
  logic                            pending_slot;
  logic       [      VoqWidth-1:0] pending_voq;
  logic                            writing;
  logic                            write_slot;

  // write side
  logic       [BeatIndexWidth-1:0] write_beat;
  logic                            write_start;
  logic                            write_active;
  logic                            write_slot_now;

  assign write_beat     = beat_index(slot_cycle, PortIndex);
  assign write_start    = pending_valid && (write_beat == '0);
  assign write_active   = write_start || writing;
  assign write_slot_now = write_start ? pending_slot : write_slot;

  // a staging beat can take new data once its old beat is written, or in the cycle it is written
  beat_mask_t [StagingCells-1:0] beat_free;

  always_comb begin
    beat_free = ~occupied;
    if (write_active) beat_free[write_slot_now][write_beat] = 1'b1;
  end

  logic                      start_other_free;
  logic                      start_same_free;
  logic                      target_slot;
  logic [BeatIndexWidth-1:0] target_beat;
  logic                      target_free;

  // a new cell prefers the other slot, so the older cell keeps its place
  assign start_other_free = beat_free[!fill_slot][0];
  assign start_same_free = beat_free[fill_slot][0];
  assign target_slot = in_cell ? fill_slot : (start_other_free ? !fill_slot : fill_slot);
  assign target_beat = in_cell ? fill_beat : '0;
  assign target_free = in_cell ? beat_free[fill_slot][fill_beat]
                                : (start_other_free || start_same_free);

  assign s_axis_tready = !rst && (hunting || target_free);

  logic beat_fire;
  logic store_beat;
  logic cell_end;
  logic early_last;
  logic missing_last;

  assign beat_fire    = s_axis_tvalid && s_axis_tready;
  assign store_beat   = beat_fire && !hunting;
  assign cell_end     = store_beat && (s_axis_tlast || (target_beat == LastBeat));
  assign early_last   = s_axis_tlast && (target_beat != LastBeat);
  assign missing_last = !s_axis_tlast && (target_beat == LastBeat);

  // header checks of beat 0, taken straight from the input on a one-beat cell
  logic [            7:0] input_destination;
  logic [ModuleWidth-1:0] input_module;
  logic [  PortWidth-1:0] input_port;
  logic                   input_parity_bad;
  logic                   input_destination_bad;
  logic [   VoqWidth-1:0] input_voq;

  assign input_destination = s_axis_tdata[8*HdrDestByte+:8];
  assign input_module = input_destination[PortWidth+:ModuleWidth];
  assign input_port = input_destination[PortWidth-1:0];
  assign input_parity_bad = ^s_axis_tdata[HeaderBits-1:0];
  assign input_destination_bad = (input_destination[7:ModuleWidth+PortWidth] != '0)
      || (int'(input_module) >= Modules) || (int'(input_port) >= Ports);
  assign input_voq = VoqWidth'(int'(input_port) * Modules + int'(input_module));

  logic                header_parity_bad;
  logic                header_destination_bad;
  logic [VoqWidth-1:0] header_voq;
  logic [        15:0] header_bytes;

  assign header_parity_bad = (target_beat == '0) ? input_parity_bad : fill_parity_bad;
  assign header_destination_bad = (target_beat == '0) ? input_destination_bad : fill_destination_bad;
  assign header_voq = (target_beat == '0) ? input_voq : fill_voq;
  assign header_bytes = (target_beat == '0) ? s_axis_tdata[15:0] : fill_header;

  // crc of the last beat from the input, compared in the check stage
  logic [CrcWidth-1:0] crc_before_beat;
  logic [CrcWidth-1:0] crc_last;

  assign crc_before_beat = (target_beat == '0) ? CrcInit : fill_crc;
  assign crc_last = crc32_result(
      crc32_last_beat(crc_before_beat, s_axis_tdata[CrcLastBeatWidth-1:0])
  );

  // check outcome, in order of precedence
  logic check_crc_bad;
  logic check_fail;
  logic check_good;
  logic [Counters-1:0] check_reason;

  assign check_crc_bad = (check_crc != check_field);
  always_comb begin
    check_reason = '0;
    if (check_framing_bad) check_reason[CountFraming] = 1'b1;
    else if (check_parity_bad) check_reason[CountParity] = 1'b1;
    else if (check_crc_bad) check_reason[CountCrc] = 1'b1;
    else if (check_destination_bad) check_reason[CountDestination] = 1'b1;
  end
  assign check_fail = check_valid && (check_reason != '0);
  assign check_good = check_valid && (check_reason == '0);

  // admission of the oldest good cell
  logic                    waiting_any;
  logic                    candidate_valid;
  logic                    candidate_slot;
  logic [    VoqWidth-1:0] candidate_voq;
  logic                    admission_try;
  logic                    admit_fire;
  logic                    limit_drop;
  logic                    head_served;
  logic                    check_enters;
  logic [StagingCells-1:0] waiting_kept;
  logic [     VoqSpan-1:0] voq_blocked;

  // Pad the blocked flags to every VOQ index, so that a smaller fabric has no
  // read past the end of them. An index past the fabric never comes from a good
  // cell.
  assign voq_blocked          = VoqSpan'(admit.blocked);

  assign waiting_any          = (waiting != '0);
  assign candidate_valid      = waiting_any || check_good;
  assign candidate_slot       = waiting_any ? head_slot : check_slot;
  assign candidate_voq        = waiting_any ? waiting_voq[head_slot] : check_voq;
  assign admission_try        = buffer_write.reserve_ready && (!pending_valid || write_start);
  assign admit_fire           = candidate_valid && admission_try && !voq_blocked[candidate_voq];
  assign limit_drop           = candidate_valid && admission_try && voq_blocked[candidate_voq];
  assign head_served          = waiting_any && admission_try;
  assign check_enters         = check_good && (waiting_any || !admission_try);
  assign waiting_kept         = waiting & ~(head_served ? StagingCells'(1) << head_slot : '0);

  assign admit.valid          = admit_fire;
  assign admit.voq            = candidate_voq;
  assign buffer_write.reserve = admit_fire;

  // buffer write
  assign buffer_write.valid   = write_active;
  assign buffer_write.first   = write_start;
  assign buffer_write.queue   = pending_voq;
  assign buffer_write.data    = staging[write_slot_now][write_beat];
  assign buffer_write.bad     = 1'b0;
  assign buffer_write.tag     = '0;

  // staging data
  always_ff @(posedge clk) begin
    if (store_beat) staging[target_slot][target_beat] <= s_axis_tdata;
  end

  // occupancy, clears before sets
  always_ff @(posedge clk) begin
    if (rst) begin
      occupied <= '0;
    end else begin
      beat_mask_t [StagingCells-1:0] next_occupied;
      next_occupied = occupied;
      if (write_active) next_occupied[write_slot_now][write_beat] = 1'b0;
      if (check_fail) next_occupied[check_slot] = next_occupied[check_slot] & ~check_mask;
      if (limit_drop) next_occupied[candidate_slot] = '0;
      if (store_beat) next_occupied[target_slot][target_beat] = 1'b1;
      occupied <= next_occupied;
    end
  end

  // fill control
  always_ff @(posedge clk) begin
    if (rst) begin
      in_cell   <= 1'b0;
      hunting   <= 1'b0;
      fill_slot <= 1'b0;
      fill_beat <= '0;
    end else begin
      if (beat_fire && hunting && s_axis_tlast) hunting <= 1'b0;
      if (store_beat) begin
        fill_slot <= target_slot;
        if (cell_end) begin
          in_cell   <= 1'b0;
          fill_beat <= '0;
          hunting   <= missing_last;
        end else begin
          in_cell   <= 1'b1;
          fill_beat <= target_beat + 1'b1;
        end
      end
    end
  end

  // running crc and header fields
  always_ff @(posedge clk) begin
    if (store_beat) begin
      fill_crc <= crc32_beat(crc_before_beat, s_axis_tdata);
      if (target_beat == '0) begin
        fill_parity_bad      <= input_parity_bad;
        fill_destination_bad <= input_destination_bad;
        fill_voq             <= input_voq;
        fill_header          <= s_axis_tdata[15:0];
      end
    end
  end

  // check stage
  always_ff @(posedge clk) begin
    if (rst) check_valid <= 1'b0;
    else check_valid <= cell_end;
  end

  always_ff @(posedge clk) begin
    if (cell_end) begin
      check_slot            <= target_slot;
      check_framing_bad     <= early_last || missing_last;
      check_parity_bad      <= header_parity_bad;
      check_destination_bad <= header_destination_bad;
      check_crc             <= crc_last;
      check_field           <= s_axis_tdata[CrcFieldLsb+:CrcWidth];
      check_voq             <= header_voq;
      check_header          <= header_bytes;
      check_mask            <= beat_mask_t'((2 * (1 << target_beat)) - 1);
    end
  end

  // waiting cells
  always_ff @(posedge clk) begin
    if (rst) begin
      waiting   <= '0;
      head_slot <= 1'b0;
    end else begin
      waiting <= waiting_kept | (check_enters ? StagingCells'(1) << check_slot : '0);
      if (waiting_kept == '1) head_slot <= head_slot;
      else if (waiting_kept != '0) head_slot <= waiting_kept[1];
      else head_slot <= check_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (check_enters) waiting_voq[check_slot] <= check_voq;
  end

  // admitted cell and write progress
  always_ff @(posedge clk) begin
    if (rst) begin
      pending_valid <= 1'b0;
      writing       <= 1'b0;
    end else begin
      if (admit_fire) pending_valid <= 1'b1;
      else if (write_start) pending_valid <= 1'b0;
      writing <= write_start || (writing && (write_beat != LastBeat));
    end
  end

  always_ff @(posedge clk) begin
    if (admit_fire) begin
      pending_slot <= candidate_slot;
      pending_voq  <= candidate_voq;
    end
    if (write_start) write_slot <= pending_slot;
  end

  // counters
  logic [Counters-1:0] count_increment;

  always_comb begin
    count_increment                = check_fail ? check_reason : '0;
    count_increment[CountAccepted] = admit_fire;
    count_increment[CountLimit]    = limit_drop;
  end

  // events, at most two raised per cycle into a two-entry queue
  localparam int EventDroppedWidth = 2;

  event_t                             check_event;
  event_t                             limit_event;
  event_t [      EventQueueDepth-1:0] event_queue;
  logic   [$clog2(EventQueueDepth):0] event_count;
  logic   [    EventDroppedWidth-1:0] event_dropped;

  always_comb begin
    check_event.location = location;
    check_event.detail   = check_header;
    check_event.slot     = slot_number;
    if (check_reason[CountFraming]) check_event.code = EvIngressFraming;
    else if (check_reason[CountParity]) check_event.code = EvIngressParity;
    else if (check_reason[CountCrc]) check_event.code = EvIngressCrc;
    else check_event.code = EvIngressDest;
    limit_event.code     = EvIngressLimit;
    limit_event.location = location;
    limit_event.detail   = EventDetailWidth'(candidate_voq);
    limit_event.slot     = slot_number;
  end

  // an event that finds the queue full is counted as dropped
  always_ff @(posedge clk) begin
    if (rst) begin
      event_count   <= '0;
      event_dropped <= '0;
    end else begin
      event_t [      EventQueueDepth-1:0] next_queue;
      logic   [$clog2(EventQueueDepth):0] next_count;
      logic   [    EventDroppedWidth-1:0] next_dropped;
      next_queue   = event_queue;
      next_count   = event_count;
      next_dropped = '0;
      if (next_count != '0) begin
        next_queue[0] = event_queue[1];
        next_count    = next_count - 1'b1;
      end
      if (check_fail && (int'(next_count) < EventQueueDepth)) begin
        next_queue[next_count[0]] = check_event;
        next_count = next_count + 1'b1;
      end else if (check_fail) begin
        next_dropped = next_dropped + 1'b1;
      end
      if (limit_drop && (int'(next_count) < EventQueueDepth)) begin
        next_queue[next_count[0]] = limit_event;
        next_count = next_count + 1'b1;
      end else if (limit_drop) begin
        next_dropped = next_dropped + 1'b1;
      end
      event_queue   <= next_queue;
      event_count   <= next_count;
      event_dropped <= next_dropped;
    end
  end

  assign events.valid         = (event_count != '0);
  assign events.event_info    = event_queue[0];
  assign events.dropped       = DroppedWidth'(event_dropped);
  assign events.charge        = '0;
  assign events.resync_ports  = '0;
  assign events.resync_module = 1'b0;

  akm_port_counters #(
      .Counters(Counters),
      .IndSpace(IndIngress)
  ) u_counters (
      .clk        (clk),
      .rst        (rst),
      .fabric_port(fabric_port),
      .increment  (count_increment),
      .regs       (regs)
  );

endmodule
