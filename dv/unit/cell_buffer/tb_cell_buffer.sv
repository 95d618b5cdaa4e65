module tb_cell_buffer
  import akm_pkg::*;
  import tb_cell_buffer_pkg::*;
#(
    parameter int Writers = 8,
    parameter int Readers = 8,
    parameter int Queues = 64,
    parameter int Capacity = ImCellCapacity,
    parameter int TagWidth = 1,
    parameter bit OutputMode = 1'b0,
    parameter int WriterPhaseOffset = 0,
    parameter int ReaderPhaseOffset = 0
);

  localparam int QueueWidth = (Queues > 1) ? $clog2(Queues) : 1;
  localparam int RowWidth = $clog2(Capacity / 2);
  localparam int LaneRows = Capacity / 2;
  localparam logic [EventLocationWidth-1:0] Location = EventLocationWidth'(333);
  localparam logic [3:0] IndSpace = OutputMode ? 4'(IndOmBuffer) : 4'(IndImBuffer);
  localparam int IndInstance = 5;
  localparam int CodeWidth = EccDataWidth + EccCheckWidth;
  localparam int WideColumns = 256;
  localparam int MacroRows = (LaneRows > 64) ? 256 : 64;
  localparam int MacroPairs = (LaneRows + MacroRows - 1) / MacroRows;
  // word bits 284 to 287 of a 64-row bank sit in flops without a flip hook
  localparam int HookColumns = (LaneRows > 64) ? BankWordWidth : 284;

  localparam logic [3:0] ItemSbe = 4'd0;
  localparam logic [3:0] ItemDbe = 4'd1;
  localparam logic [3:0] ItemLeak = 4'd2;

  localparam int MaxErrors = 20;
  localparam int SettleCycles = 32;
  localparam int DrainLimit = 4 * Capacity * SlotCycles;
  localparam int CycleLimit = 200000;

  typedef enum int {
    PhaseTraffic,
    PhaseDrain,
    PhaseSettle,
    PhaseRegisters,
    PhaseDone
  } phase_e;

  typedef struct {
    cell_t entry;
    int    grant_cycle;
    logic  dbe_seen;
  } read_t;

  typedef struct {
    int          first;
    int          last;
    event_code_e code;
    int          detail;
  } leak_event_t;

  typedef struct {
    int                      cycle;
    logic                    answer;
    logic                    error;
    logic [IndDataWidth-1:0] data;
  } reg_read_t;

  // clock, reset and slot cycle
  logic                      clk;
  logic                      rst;
  logic [SlotCycleWidth-1:0] slot_cycle;
  logic [     SlotWidth-1:0] slot_number;
  logic                      slot_last;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  // interfaces
  akm_buf_wr_if #(
      .QueueWidth(QueueWidth),
      .TagWidth  (TagWidth)
  ) write_port[Writers] ();
  akm_buf_rd_if #(
      .QueueWidth(QueueWidth),
      .TagWidth  (TagWidth)
  ) read_port[Readers] ();
  akm_buf_status_if #(.RowWidth(RowWidth)) status ();
  akm_event_if events ();
  akm_reg_if regs ();

  // driven inputs and sampled outputs
  logic                  wr_valid        [Writers];
  logic                  wr_first        [Writers];
  logic [QueueWidth-1:0] wr_queue        [Writers];
  logic [ BeatWidth-1:0] wr_data         [Writers];
  logic                  wr_bad          [Writers];
  logic [  TagWidth-1:0] wr_tag          [Writers];
  logic                  wr_want_reserve [Writers];
  logic                  wr_reserve      [Writers];
  logic                  wr_reserve_ready[Writers];

  logic                  rd_request      [Readers];
  logic [QueueWidth-1:0] rd_queue        [Readers];
  logic                  rd_grant        [Readers];
  logic                  rd_valid        [Readers];
  logic                  rd_first        [Readers];
  logic                  rd_last         [Readers];
  logic [ BeatWidth-1:0] rd_data         [Readers];
  logic                  rd_bad          [Readers];
  logic [  TagWidth-1:0] rd_tag          [Readers];

  for (genvar w = 0; w < Writers; w++) begin : g_writer
    assign write_port[w].valid   = wr_valid[w];
    assign write_port[w].first   = wr_first[w];
    assign write_port[w].queue   = wr_queue[w];
    assign write_port[w].data    = wr_data[w];
    assign write_port[w].bad     = wr_bad[w];
    assign write_port[w].tag     = wr_tag[w];
    assign wr_reserve_ready[w]   = write_port[w].reserve_ready;
    assign wr_reserve[w]         = wr_want_reserve[w] & wr_reserve_ready[w];
    assign write_port[w].reserve = wr_reserve[w];
  end

  for (genvar r = 0; r < Readers; r++) begin : g_reader
    assign read_port[r].request = rd_request[r];
    assign read_port[r].queue   = rd_queue[r];
    assign rd_grant[r]          = read_port[r].grant;
    assign rd_valid[r]          = read_port[r].valid;
    assign rd_first[r]          = read_port[r].first;
    assign rd_last[r]           = read_port[r].last;
    assign rd_data[r]           = read_port[r].data;
    assign rd_bad[r]            = read_port[r].bad;
    assign rd_tag[r]            = read_port[r].tag;
  end

  akm_cell_buffer #(
      .Writers          (Writers),
      .Readers          (Readers),
      .Queues           (Queues),
      .Capacity         (Capacity),
      .TagWidth         (TagWidth),
      .OutputMode       (OutputMode),
      .WriterPhaseOffset(WriterPhaseOffset),
      .ReaderPhaseOffset(ReaderPhaseOffset),
      .IndSpace         (IndSpace)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .location      (Location),
      .instance_index(ModuleWidth'(IndInstance)),
      .write_port    (write_port),
      .read_port     (read_port),
      .status        (status),
      .events        (events),
      .regs          (regs)
  );

  bind akm_cell_buffer akm_cell_buffer_checker #(
      .Writers          (Writers),
      .Readers          (Readers),
      .Queues           (Queues),
      .Capacity         (Capacity),
      .OutputMode       (OutputMode),
      .WriterPhaseOffset(WriterPhaseOffset),
      .ReaderPhaseOffset(ReaderPhaseOffset),
      .TagWidth         (TagWidth)
  ) u_checker (.*);

  // test knobs
  string test_name;
  int    traffic_cycles;
  int    write_percent;
  int    read_percent;
  int    delay_percent;
  int    hot_queues;
  int    same_percent;
  int    fresh_percent;
  int    repeat_percent;
  int    bad_percent;
  int    empty_request_percent;
  int    sbe_percent;
  int    dbe_percent;
  bit    mid_cell;
  int    fill_level;
  bit    exhaust;
  int    resets_planned;
  bit    leak;

  // corner hits and the minimum each test needs
  typedef enum int {
    HitSame,
    HitFresh,
    HitRepeat,
    HitPartial,
    HitRefused,
    HitSkip,
    HitFull,
    HitReset,
    HitSbe,
    HitDbe,
    HitMidCell,
    HitBad,
    HitRecycle,
    HitAllBusy,
    HitLeak,
    HitCount
  } hit_e;

  int hits[HitCount];
  int needs[HitCount];
  longint cells_written;
  longint cells_read;

  // checker state
  cell_buffer_model model;
  int errors;
  int cycle;
  int total_cycles;
  int reset_hold;
  int reset_seen;
  int reset_at;
  int resets_done;
  bit after_reset;
  phase_e phase;
  int phase_cycles;
  bit fill_done;
  int expected_unreserved;
  int ready_pointer;
  bit ready_partial;

  cell_t writer_entry[Writers];
  int writer_start[Writers];
  bit writer_busy[Writers];
  bit writer_pending[Writers];
  bit writer_reserved[Writers];
  read_t reads[Readers][$];
  int free_cycle[$];
  int free_lane[$];
  int last_enqueue[MaxQueues];
  bit enqueue_to_empty[MaxQueues];
  int last_dequeue[MaxQueues];
  reg_read_t reg_reads[$];
  event_code_e next_event;
  longint event_count[64];
  int lane_allocations[Lanes];
  leak_event_t leak_events[$];
  int leak_expected;
  int alloc_armed_lane;
  int alloc_armed_row;
  int lost_free_cycle;
  int leak_step;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int writer_phase(int w);
    return (w + WriterPhaseOffset) % SlotCycles;
  endfunction

  function automatic int reader_phase(int r);
    return (r + ReaderPhaseOffset) % SlotCycles;
  endfunction

  function automatic int beat_at(int slot, int phase_value);
    return (slot - phase_value + SlotCycles) % SlotCycles;
  endfunction

  function automatic int pick_queue();
    if (hot_queues > 0) return $urandom_range(hot_queues - 1);
    return $urandom_range(Queues - 1);
  endfunction

  function automatic int pick_nonempty();
    int start = $urandom_range(Queues - 1);
    for (int i = 0; i < Queues; i++) begin
      int q = (start + i) % Queues;
      if (!model.empty(q)) return q;
    end
    return -1;
  endfunction

  function automatic logic [BeatWidth-1:0] random_beat();
    logic [BeatWidth-1:0] beat;
    for (int i = 0; i < BeatWidth / 32; i++) beat[32*i+:32] = $urandom();
    return beat;
  endfunction

  function automatic cell_t make_entry(int w);
    cell_t entry;
    entry = '0;
    entry.writer = 16'(w);
    entry.queue = 16'(pick_queue());
    entry.tag = MaxTagWidth'($urandom_range((1 << TagWidth) - 1));
    for (int b = 0; b < CellBeats; b++) begin
      entry.data[b] = random_beat();
      if ($urandom_range(99) < bad_percent) entry.bad_beats[b] = 1'b1;
    end
    return entry;
  endfunction

  function automatic void configure();
    traffic_cycles = 2000;
    write_percent = 100;
    read_percent = 100;
    delay_percent = 0;
    hot_queues = 0;
    same_percent = 0;
    fresh_percent = 0;
    repeat_percent = 0;
    bad_percent = 0;
    empty_request_percent = 0;
    sbe_percent = 0;
    dbe_percent = 0;
    mid_cell = 0;
    fill_level = 0;
    exhaust = 0;
    resets_planned = 0;
    leak = 0;
    for (int h = 0; h < HitCount; h++) needs[h] = 0;
    needs[HitPartial] = OutputMode ? 0 : 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "full_rate";
    case (test_name)
      "full_rate": begin
        fill_level = Capacity / 4;
        bad_percent = 1;
        empty_request_percent = 5;
        traffic_cycles = 3 * Capacity * SlotCycles / Writers;
        needs[HitBad] = 1;
        needs[HitRecycle] = 1;
        needs[HitAllBusy] = traffic_cycles / 2;
      end
      "random_gaps": begin
        write_percent = 60;
        read_percent = 55;
        delay_percent = 20;
        hot_queues = (Queues > 4) ? 4 : Queues;
        bad_percent = 2;
        empty_request_percent = 20;
        traffic_cycles = 4 * Capacity * SlotCycles / Writers;
        needs[HitBad] = 1;
        needs[HitRecycle] = 1;
      end
      "lanes_full": begin
        fill_level = Capacity;
        read_percent = 90;
        traffic_cycles = 2 * Capacity * SlotCycles / Writers + 2000;
        needs[HitFull] = 1;
        needs[HitRefused] = OutputMode ? 0 : 1;
        needs[HitSkip] = OutputMode ? 1 : 0;
      end
      "reserve_exhaust": begin
        exhaust = 1;
        traffic_cycles = Capacity * SlotCycles / Writers + 400;
        needs[HitFull] = 1;
        needs[HitRefused] = OutputMode ? 0 : 1;
        needs[HitPartial] = OutputMode ? 0 : 1;
      end
      "sbe": begin
        fill_level = Capacity / 4;
        sbe_percent = 5;
        traffic_cycles = 1500;
        needs[HitSbe] = 20;
      end
      "dbe": begin
        fill_level = Capacity / 4;
        dbe_percent = 2;
        traffic_cycles = 1500;
        needs[HitDbe] = 5;
      end
      "dbe_mid_cell": begin
        fill_level = Capacity / 8;
        dbe_percent = 3;
        sbe_percent = 3;
        mid_cell = 1;
        traffic_cycles = 1500;
        needs[HitMidCell] = 5;
        needs[HitSbe] = 5;
      end
      "back_to_back": begin
        hot_queues = 2;
        repeat_percent = 90;
        needs[HitRepeat] = 20;
      end
      "enqueue_then_dequeue": begin
        write_percent = 50;
        read_percent = 70;
        fresh_percent = 95;
        needs[HitFresh] = 20;
      end
      "same_cycle": begin
        hot_queues = 3;
        same_percent = 95;
        needs[HitSame] = 20;
      end
      "reset_mid_traffic": begin
        resets_planned = 3;
        bad_percent = 1;
        fresh_percent = 30;
        empty_request_percent = 30;
        needs[HitReset] = 3;
      end
      "leak": begin
        leak = 1;
        fill_level = Capacity / 8;
        traffic_cycles = 3 * Capacity * SlotCycles / Writers;
        needs[HitLeak] = 3;
        needs[HitRecycle] = 1;
      end
      "random_init": begin
        write_percent = 80;
        read_percent  = 80;
        bad_percent   = 1;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endfunction

  function automatic void clear_state();
    model.reset();
    for (int w = 0; w < Writers; w++) begin
      writer_busy[w] = 0;
      writer_pending[w] = 0;
      writer_reserved[w] = 0;
    end
    for (int r = 0; r < Readers; r++) reads[r].delete();
    free_cycle.delete();
    free_lane.delete();
    for (int q = 0; q < MaxQueues; q++) begin
      last_enqueue[q] = -10;
      last_dequeue[q] = -10;
      enqueue_to_empty[q] = 0;
    end
    reg_reads.delete();
    fill_done = 0;
    for (int l = 0; l < Lanes; l++) lane_allocations[l] = 0;
    leak_events.delete();
    leak_expected = 0;
    alloc_armed_lane = -1;
    lost_free_cycle = -1;
    leak_step = 0;
    expected_unreserved = LaneRows;
    ready_partial = 0;
    next_event = EvNone;
  endfunction

  function automatic void drive_idle();
    for (int w = 0; w < Writers; w++) begin
      wr_valid[w] <= 1'b0;
      wr_first[w] <= 1'b0;
      wr_queue[w] <= '0;
      wr_data[w] <= '0;
      wr_bad[w] <= 1'b0;
      wr_tag[w] <= '0;
      wr_want_reserve[w] <= 1'b0;
    end
    for (int r = 0; r < Readers; r++) begin
      rd_request[r] <= 1'b0;
      rd_queue[r]   <= '0;
    end
    regs.req_valid <= 1'b0;
    regs.req_write <= 1'b0;
    regs.req_addr  <= '0;
    regs.req_wdata <= '0;
  endfunction

  // random inputs while reset is asserted
  function automatic void drive_noise();
    for (int w = 0; w < Writers; w++) begin
      wr_valid[w] <= 1'($urandom());
      wr_first[w] <= 1'($urandom());
      wr_queue[w] <= QueueWidth'($urandom_range(Queues - 1));
      wr_data[w] <= random_beat();
      wr_bad[w] <= 1'($urandom());
      wr_tag[w] <= TagWidth'($urandom());
      wr_want_reserve[w] <= 1'($urandom());
    end
    for (int r = 0; r < Readers; r++) begin
      rd_request[r] <= 1'($urandom());
      rd_queue[r]   <= QueueWidth'($urandom_range(Queues - 1));
    end
    regs.req_valid <= 1'($urandom());
    regs.req_write <= 1'b0;
    regs.req_addr  <= {IndSpace, 4'(IndInstance), 4'h0, 4'($urandom_range(2))};
    regs.req_wdata <= '0;
  endfunction

  // beats on the read ports, and the ecc event they raise in the next cycle
  function automatic void check_reads();
    int dbe_reader = -1;
    int sbe_reader = -1;
    for (int r = 0; r < Readers; r++) begin
      bit expected = 0;
      if (reads[r].size() > 0) begin
        int b = cycle - reads[r][0].grant_cycle - BufReadLatency;
        if (b >= 0 && b < CellBeats) begin
          cell_t entry = reads[r][0].entry;
          int read_cycle = reads[r][0].grant_cycle + b;
          logic [BeatWidth-1:0] data = entry.data[b];
          logic bad = 1'b0;
          bit corrected = 0;
          bit uncorrectable = 0;
          expected = 1;

          // expected beat after correction
          for (int k = 0; k < EccWords; k++) begin
            int flips = word_flips(entry.flips[b], k);
            if (flips == 1) begin
              corrected = 1;
              model.sbe_words++;
            end else if (flips >= 2) begin
              uncorrectable = 1;
              model.dbe_words++;
              for (int i = 0; i < EccDataWidth; i++) begin
                data[k*EccDataWidth+i] ^= entry.flips[b][k*CodeWidth+i];
              end
            end
          end
          if (uncorrectable && !reads[r][0].dbe_seen) begin
            reads[r][0].dbe_seen = 1'b1;
            model.dbe_cells++;
            hits[HitDbe]++;
            if (b > 0) hits[HitMidCell]++;
            if (dbe_reader < 0) dbe_reader = r;
          end
          if (corrected) begin
            hits[HitSbe]++;
            if (sbe_reader < 0) sbe_reader = r;
          end
          for (int k = 0; k < CellBeats; k++) begin
            if (int'(entry.start) + k <= read_cycle) bad |= entry.bad_beats[k];
          end
          bad |= reads[r][0].dbe_seen;

          if (rd_valid[r] !== 1'b1) begin
            fail($sformatf("reader %0d beat %0d of cell %0d missing", r, b, entry.serial));
          end else begin
            if (rd_first[r] !== (b == 0))
              fail($sformatf("reader %0d first wrong at beat %0d", r, b));
            if (rd_last[r] !== (b == CellBeats - 1)) begin
              fail($sformatf("reader %0d last wrong at beat %0d", r, b));
            end
            if (rd_data[r] !== data) begin
              fail($sformatf(
                   "reader %0d cell %0d queue %0d beat %0d data %h expected %h",
                   r,
                   entry.serial,
                   entry.queue,
                   b,
                   rd_data[r],
                   data
                   ));
            end
            if (b == 0 && rd_tag[r] !== TagWidth'(entry.tag)) begin
              fail($sformatf(
                   "reader %0d cell %0d tag %0d expected %0d", r, entry.serial, rd_tag[r], entry.tag
                   ));
            end
            if (b != 0 && rd_tag[r] !== '0) fail($sformatf("reader %0d tag off beat 0", r));
            if (rd_bad[r] !== bad) begin
              fail($sformatf(
                   "reader %0d cell %0d beat %0d bad %b expected %b",
                   r,
                   entry.serial,
                   b,
                   rd_bad[r],
                   bad
                   ));
            end
            if (bad) hits[HitBad]++;
          end
          if (b == CellBeats - 1) begin
            void'(reads[r].pop_front());
            cells_read++;
          end
        end
      end
      if (!expected) begin
        if (rd_valid[r] !== 1'b0 || rd_first[r] !== 1'b0 || rd_last[r] !== 1'b0
            || rd_data[r] !== '0 || rd_bad[r] !== 1'b0 || rd_tag[r] !== '0) begin
          fail($sformatf("reader %0d output not idle", r));
        end
      end
    end
    if (dbe_reader >= 0) next_event = EvBufferDbe;
    else if (sbe_reader >= 0) next_event = EvBufferSbe;
    else next_event = EvNone;
  endfunction

  // dequeues of this cycle; returns the lane read by the reader at beat 0, or -1
  function automatic int check_grants(bit writer_starting);
    int slot = int'(slot_cycle);
    int read_lane = -1;
    for (int r = 0; r < Readers; r++) begin
      bit start = beat_at(slot, reader_phase(r)) == 0;
      int q = int'(rd_queue[r]);
      bit expected_grant;
      if (!start || rd_request[r] !== 1'b1) begin
        if (rd_grant[r] !== 1'b0) fail($sformatf("reader %0d granted without a request", r));
        continue;
      end
      expected_grant = !model.empty(q) && !model.skip(q, writer_starting);
      if (rd_grant[r] !== expected_grant) begin
        fail($sformatf(
             "reader %0d queue %0d depth %0d grant %b expected %b (free rows %0d %0d)",
             r,
             q,
             model.depth(
                 q
             ),
             rd_grant[r],
             expected_grant,
             model.free_rows[0],
             model.free_rows[1]
             ));
      end
      if (!model.empty(q) && !expected_grant) hits[HitSkip]++;
      if (expected_grant) begin
        read_t read;
        read.entry = model.dequeue(q);
        read.grant_cycle = cycle;
        read.dbe_seen = 1'b0;
        reads[r].push_back(read);
        read_lane = int'(read.entry.lane);
        free_cycle.push_back(cycle + CellBeats - 1);
        free_lane.push_back(read_lane);
        if (last_dequeue[q] == cycle - 1) hits[HitRepeat]++;
        if (last_enqueue[q] == cycle - 1 && enqueue_to_empty[q] && model.empty(q)) begin
          hits[HitFresh]++;
        end
        last_dequeue[q] = cycle;
      end
    end
    return read_lane;
  endfunction

  // enqueues, frees and reservations of this cycle
  function automatic void check_writes(int read_lane);
    for (int w = 0; w < Writers; w++) begin
      if (wr_valid[w] && wr_first[w]) begin
        cell_t entry = writer_entry[w];
        int q = int'(entry.queue);
        int lane = model.choose_lane(read_lane);
        if (last_dequeue[q] == cycle) hits[HitSame]++;
        enqueue_to_empty[q] = model.empty(q);
        last_enqueue[q] = cycle;
        if (!model.enqueue(entry, lane)) fail($sformatf("writer %0d: %s", w, model.last_error));
        writer_entry[w] = entry;
        cells_written++;
        if (lane_allocations[lane] >= LaneRows) hits[HitRecycle]++;
        lane_allocations[lane]++;
        if (lane == alloc_armed_lane) begin
          expect_leak_event(cycle + 2, cycle + 2, EvBufferDoubleAlloc,
                            (lane << RowWidth) | alloc_armed_row);
          alloc_armed_lane = -1;
        end
      end
    end

    while (free_cycle.size() > 0 && free_cycle[0] <= cycle) begin
      if (free_cycle[0] == lost_free_cycle) model.lose();
      else model.free(free_lane[0]);
      void'(free_cycle.pop_front());
      void'(free_lane.pop_front());
    end

    for (int w = 0; w < Writers; w++) begin
      if (wr_reserve[w] === 1'b1) begin
        if (writer_reserved[w]) fail($sformatf("writer %0d double reservation", w));
        writer_reserved[w] = 1;
        writer_pending[w]  = 0;
        if (!model.reserve()) fail($sformatf("writer %0d: %s", w, model.last_error));
      end else if (wr_want_reserve[w]) begin
        hits[HitRefused]++;
      end
    end
    expected_unreserved = model.unreserved();
    if (model.stored + model.reserved >= Capacity - 1) hits[HitFull]++;
    if (!fill_done && (fill_level > 0) && (model.stored + model.reserved >= fill_level
        || (!OutputMode && expected_unreserved == 0 && model.reserved == 0))) begin
      fill_done = 1;
    end
  endfunction

  // every writer and every reader moving a beat in this cycle
  function automatic void check_busy();
    bit busy = 1;
    for (int w = 0; w < Writers; w++) busy &= wr_valid[w] === 1'b1;
    for (int r = 0; r < Readers; r++) busy &= rd_valid[r] === 1'b1;
    if (busy) hits[HitAllBusy]++;
  endfunction

  // free_rows_min and reserve_ready against the unreserved rows after the last cycle
  function automatic void check_status();
    int ready_count = 0;
    int ready_index = -1;
    if (status.free_rows_min !== (RowWidth + 1)'(expected_unreserved)) begin
      fail($sformatf(
           "free_rows_min %0d expected %0d%s",
           status.free_rows_min,
           expected_unreserved,
           (cycle == 0) ? " in the first cycle after reset" : ""
           ));
    end
    for (int w = 0; w < Writers; w++) begin
      if (wr_reserve_ready[w] === 1'b1) begin
        ready_count++;
        ready_index = w;
      end else if (wr_reserve_ready[w] !== 1'b0) begin
        fail($sformatf("writer %0d reserve_ready unknown", w));
      end
    end
    if (OutputMode || expected_unreserved <= 0) begin
      if (ready_count != 0) fail($sformatf("reserve_ready offered to %0d writers", ready_count));
      ready_partial = 0;
    end else if (expected_unreserved >= Writers) begin
      if (ready_count != Writers) begin
        fail($sformatf(
             "reserve_ready offered to %0d writers with %0d rows%s",
             ready_count,
             expected_unreserved,
             (cycle == 0) ? " in the first cycle after reset" : ""
             ));
      end
      ready_partial = 0;
    end else begin
      hits[HitPartial]++;
      if (ready_count != 1) begin
        fail($sformatf(
             "reserve_ready offered to %0d writers with %0d rows", ready_count, expected_unreserved
             ));
      end else if (ready_partial && ready_index != (ready_pointer + 1) % Writers) begin
        fail($sformatf("reserve_ready pointer moved from %0d to %0d", ready_pointer, ready_index));
      end
      ready_partial = (ready_count == 1);
      ready_pointer = ready_index;
    end
  endfunction

  function automatic void expect_leak_event(int first, int last, event_code_e code, int detail);
    leak_event_t entry;
    entry.first  = first;
    entry.last   = last;
    entry.code   = code;
    entry.detail = detail;
    leak_events.push_back(entry);
    leak_expected++;
  endfunction

  // leak events are sent ahead of ecc events, inside their own window
  function automatic void check_events(event_code_e expected);
    int leak_index = -1;
    for (int i = 0; i < leak_events.size(); i++) begin
      if (leak_index < 0 && leak_events[i].first <= cycle && cycle <= leak_events[i].last
          && events.valid === 1'b1 && events.event_info.code === leak_events[i].code) begin
        leak_index = i;
      end
    end
    if (events.valid === 1'b1) begin
      event_count[int'(events.event_info.code)]++;
      if (events.event_info.location !== Location) begin
        fail($sformatf("event location %0d expected %0d", events.event_info.location, Location));
      end
      if (leak_index >= 0) begin
        if (events.event_info.detail !== EventDetailWidth'(leak_events[leak_index].detail)) begin
          fail($sformatf(
               "event %s detail %0d expected %0d",
               events.event_info.code.name(),
               events.event_info.detail,
               leak_events[leak_index].detail
               ));
        end
        hits[HitLeak]++;
        leak_events.delete(leak_index);
      end else if (events.event_info.code !== expected) begin
        fail($sformatf("event %s expected %s", events.event_info.code.name(), expected.name()));
      end
    end else if (events.valid !== 1'b0) begin
      fail("event valid unknown");
    end else if (expected != EvNone) begin
      fail($sformatf("event %s missing", expected.name()));
    end
    for (int i = leak_events.size() - 1; i >= 0; i--) begin
      if (leak_events[i].last <= cycle) begin
        fail($sformatf("event %s missing", leak_events[i].code.name()));
        leak_events.delete(i);
      end
    end
  endfunction

  function automatic void check_registers();
    bit answer = 0;
    if (reg_reads.size() > 0 && reg_reads[0].cycle == cycle) begin
      reg_read_t read = reg_reads.pop_front();
      answer = read.answer;
      if (read.answer) begin
        if (regs.rsp_valid !== 1'b1) begin
          fail("no register response");
        end else if (regs.rsp_error !== read.error || regs.rsp_rdata !== read.data) begin
          fail($sformatf(
               "register response %0d error %b expected %0d error %b",
               regs.rsp_rdata,
               regs.rsp_error,
               read.data,
               read.error
               ));
        end
      end
    end
    if (!answer) begin
      if (regs.rsp_valid !== 1'b0 || regs.rsp_rdata !== '0 || regs.rsp_error !== 1'b0) begin
        fail("register response without a request to this buffer");
      end
    end
  endfunction

  function automatic void request_register(logic [3:0] space, int instance_index, logic [3:0] item,
                                           bit write);
    reg_read_t read;
    read.cycle  = cycle + 1 + 2;
    read.answer = space == IndSpace && instance_index == IndInstance;
    read.error  = write || item > ItemLeak;
    case (item)
      ItemSbe:  read.data = IndDataWidth'(model.sbe_words);
      ItemDbe:  read.data = IndDataWidth'(model.dbe_cells);
      ItemLeak: read.data = IndDataWidth'(leak_expected);
      default:  read.data = '0;
    endcase
    if (read.error) read.data = '0;
    reg_reads.push_back(read);
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_addr  <= {space, 4'(instance_index), 4'h0, item};
    regs.req_wdata <= write ? 32'hffff_ffff : 32'h0;
  endfunction

  // inputs of the next cycle
  function automatic void drive_next(int next_slot, bit first_after_reset);
    int next_cycle = cycle + 1;
    int writer_queue_now = -1;
    bit writes_open = phase == PhaseTraffic;
    bit reads_open = (phase == PhaseTraffic && (fill_level == 0 || fill_done) && !exhaust)
        || phase == PhaseDrain;
    int starts = 0;

    for (int w = 0; w < Writers; w++) begin
      int beat = beat_at(next_slot, writer_phase(w));
      wr_want_reserve[w] <= 1'b0;
      if (writer_busy[w] && next_cycle - writer_start[w] >= CellBeats) writer_busy[w] = 0;
      if (writer_busy[w]) begin
        int b = next_cycle - writer_start[w];
        wr_valid[w] <= 1'b1;
        wr_first[w] <= 1'b0;
        wr_data[w]  <= writer_entry[w].data[b];
        wr_bad[w]   <= writer_entry[w].bad_beats[b];
      end else begin
        bit start = 0;
        wr_valid[w] <= 1'b0;
        wr_first[w] <= 1'b0;
        wr_bad[w]   <= 1'b0;
        if (beat == 0) begin
          if (OutputMode) begin
            start = (writes_open && $urandom_range(99) < write_percent || first_after_reset) &&
                model.stored + starts < Capacity;
          end else begin
            start = writer_reserved[w] && $urandom_range(99) >= delay_percent;
          end
        end
        if (start) begin
          writer_entry[w] = make_entry(w);
          writer_entry[w].start = 32'(next_cycle);
          writer_start[w] = next_cycle;
          writer_busy[w] = 1;
          writer_reserved[w] = 0;
          starts++;
          writer_queue_now = int'(writer_entry[w].queue);
          wr_valid[w] <= 1'b1;
          wr_first[w] <= 1'b1;
          wr_queue[w] <= QueueWidth'(writer_entry[w].queue);
          wr_tag[w]   <= TagWidth'(writer_entry[w].tag);
          wr_data[w]  <= writer_entry[w].data[0];
          wr_bad[w]   <= writer_entry[w].bad_beats[0];
        end
      end

      // cell arrivals, one decision per slot
      if (!OutputMode && (writes_open || first_after_reset)) begin
        if (first_after_reset) writer_pending[w] = 1;
        if (beat == 0 && !writer_pending[w] && $urandom_range(99) < write_percent) begin
          writer_pending[w] = 1;
        end
        if (writer_pending[w] && !writer_reserved[w]) wr_want_reserve[w] <= 1'b1;
      end
    end

    for (int r = 0; r < Readers; r++) begin
      int beat = beat_at(next_slot, reader_phase(r));
      int q = -1;
      rd_request[r] <= 1'b0;
      if (beat != 0 || !reads_open) continue;
      if (phase == PhaseTraffic && $urandom_range(99) >= read_percent) continue;
      if (writer_queue_now >= 0 && !model.empty(
              writer_queue_now
          ) && $urandom_range(
              99
          ) < same_percent) begin
        q = writer_queue_now;
      end
      if (q < 0 && $urandom_range(99) < fresh_percent) begin
        for (int c = 0; c < Queues; c++) begin
          if (last_enqueue[c] == cycle && enqueue_to_empty[c] && !model.empty(c)) q = c;
        end
      end
      if (q < 0 && $urandom_range(99) < repeat_percent) begin
        for (int c = 0; c < Queues; c++) begin
          if (last_dequeue[c] == cycle && !model.empty(c)) q = c;
        end
      end
      if (q < 0 && OutputMode && (phase == PhaseTraffic || first_after_reset) && $urandom_range(
              99
          ) < empty_request_percent) begin
        q = $urandom_range(Queues - 1);
      end
      if (q < 0) q = pick_nonempty();
      if (q >= 0) begin
        rd_request[r] <= 1'b1;
        rd_queue[r]   <= QueueWidth'(q);
      end
    end

    regs.req_valid <= 1'b0;
    regs.req_write <= 1'b0;
  endfunction

  // errors injected through the bank models, between clock edges
  int   flip_bank_index;
  int   flip_column;
  event flip_event;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_flip_bank
    for (genvar pair = 0; pair < MacroPairs; pair++) begin : g_flip_pair
      localparam int PairRows = (LaneRows - pair * MacroRows < MacroRows) ?
          LaneRows - pair * MacroRows : MacroRows;

      always @(flip_event) begin
        if (flip_bank_index == bank) begin
          for (int row = 0; row < PairRows; row++) begin
            if (flip_column < WideColumns) begin
              u_dut.gen_bank[bank].u_ram.gen_pair[pair].gen_wide[0].gen_macro.u_macro.flip_bit(
                  row, flip_column);
            end else begin
              u_dut.gen_bank[bank].u_ram.gen_pair[pair].gen_narrow[0].gen_macro.u_macro.flip_bit(
                  row, flip_column - WideColumns);
            end
          end
        end
      end
    end
  end

  task automatic flip_bank(int bank, int column);
    flip_bank_index = bank;
    flip_column = column;
    ->flip_event;
    #0;
  endtask

  // a stored beat is hit when it was written before this cycle and is read in it or later
  function automatic bit beat_exposed(cell_t entry, int b, int grant_cycle);
    if (int'(entry.start) + b > cycle - 1) return 0;
    return grant_cycle < 0 || grant_cycle + b >= cycle;
  endfunction

  // flips columns of one bank in every row; refused when a hit word already has a flip
  function automatic bit apply_flips(int b, int lane, int column_a, int column_b);
    int word = column_a / CodeWidth;
    foreach (model.cells[serial]) begin
      cell_t entry = model.cells[serial];
      if (int'(entry.lane) == lane && beat_exposed(
              entry, b, -1
          ) && word_flips(
              entry.flips[b], word
          ) != 0) begin
        return 0;
      end
    end
    for (int r = 0; r < Readers; r++) begin
      for (int i = 0; i < reads[r].size(); i++) begin
        if (int'(reads[r][i].entry.lane) == lane && beat_exposed(
                reads[r][i].entry, b, reads[r][i].grant_cycle
            ) && word_flips(
                reads[r][i].entry.flips[b], word
            ) != 0) begin
          return 0;
        end
      end
    end
    foreach (model.cells[serial]) begin
      if (int'(model.cells[serial].lane) == lane && beat_exposed(model.cells[serial], b, -1)) begin
        model.cells[serial].flips[b][column_a] ^= 1'b1;
        if (column_b >= 0) model.cells[serial].flips[b][column_b] ^= 1'b1;
      end
    end
    for (int r = 0; r < Readers; r++) begin
      for (int i = 0; i < reads[r].size(); i++) begin
        if (int'(reads[r][i].entry.lane) == lane && beat_exposed(
                reads[r][i].entry, b, reads[r][i].grant_cycle
            )) begin
          reads[r][i].entry.flips[b][column_a] ^= 1'b1;
          if (column_b >= 0) reads[r][i].entry.flips[b][column_b] ^= 1'b1;
        end
      end
    end
    return 1;
  endfunction

  task automatic inject_errors();
    int b = $urandom_range(CellBeats - 1);
    int lane = $urandom_range(1);
    int word;
    int column_a;
    int column_b = -1;
    bit double_error;
    if (phase != PhaseTraffic || rst) return;
    if ($urandom_range(99) >= sbe_percent + dbe_percent) return;
    double_error = $urandom_range(sbe_percent + dbe_percent - 1) >= sbe_percent;

    // mid-cell: aim at a beat that a reader has not reached yet
    if (mid_cell && double_error) begin
      for (int r = 0; r < Readers; r++) begin
        if (reads[r].size() > 0 && cycle - reads[r][0].grant_cycle >= 1
            && cycle - reads[r][0].grant_cycle + 1 < CellBeats) begin
          b = cycle - reads[r][0].grant_cycle + 1;
          lane = int'(reads[r][0].entry.lane);
        end
      end
    end

    column_a = $urandom_range(HookColumns - 1);
    word = column_a / CodeWidth;
    if (double_error) begin
      column_b = word * CodeWidth + $urandom_range(CodeWidth - 1);
      if (column_b == column_a || column_b >= HookColumns) return;
    end
    if (apply_flips(b, lane, column_a, column_b)) begin
      flip_bank(2 * b + lane, column_a);
      if (column_b >= 0) flip_bank(2 * b + lane, column_b);
    end
  endtask

  // Leaks are forced into the ownership map between clock edges: a free row
  // marked owned before it is allocated, then a cell in transfer marked free
  // before it is freed, which loses its row for good.
  logic [LaneRows-1:0] owned_bits;

  task automatic set_owned(int lane, int row, logic value);
    owned_bits = u_dut.owned[lane];
    owned_bits[row] = value;
    if (lane == 0) begin
      force u_dut.owned[0] = owned_bits;
      release u_dut.owned[0];
    end else begin
      force u_dut.owned[1] = owned_bits;
      release u_dut.owned[1];
    end
  endtask

  task automatic inject_leaks();
    if (phase != PhaseTraffic || rst) return;
    if (leak_step == 0 && cycle >= traffic_cycles / 3) begin
      int lane = $urandom_range(Lanes - 1);
      if (u_dut.free_empty[lane]) return;
      alloc_armed_lane = lane;
      alloc_armed_row  = int'(u_dut.free_head[lane]);
      set_owned(lane, alloc_armed_row, 1'b1);
      leak_step = 1;
    end else if (leak_step == 1 && alloc_armed_lane < 0 && cycle >= 2 * traffic_cycles / 3) begin
      for (int r = 0; r < Readers && leak_step == 1; r++) begin
        for (int i = 0; i < reads[r].size(); i++) begin
          int grant_cycle = reads[r][i].grant_cycle;
          if (leak_step == 1 && grant_cycle + 1 <= cycle && cycle <= grant_cycle + CellBeats - 2)
          begin
            int lane = int'(u_dut.rd_cell[r][RowWidth]);
            int row = int'(u_dut.rd_cell[r][RowWidth-1:0]);
            if (lane != int'(reads[r][i].entry.lane)) begin
              fail($sformatf(
                   "reader %0d reads lane %0d, the model has %0d", r, lane, reads[r][i].entry.lane
                   ));
            end
            // the checker's own accounting cannot follow a lost row
            $assertoff(0, u_dut.u_checker);
            set_owned(lane, row, 1'b0);
            lost_free_cycle = grant_cycle + CellBeats - 1;
            expect_leak_event(lost_free_cycle + 2, lost_free_cycle + 2, EvBufferDoubleFree,
                              (lane << RowWidth) | row);
            expect_leak_event(lost_free_cycle + 1, lost_free_cycle + 5, EvBufferConservation,
                              2 * LaneRows - 1);
            leak_step = 2;
          end
        end
      end
    end
  endtask

  function automatic void next_phase();
    phase_cycles++;
    case (phase)
      PhaseTraffic: begin
        if (phase_cycles >= traffic_cycles) begin
          phase = PhaseDrain;
          phase_cycles = 0;
        end
      end
      PhaseDrain: begin
        bit idle = model.queued() == 0;
        for (int w = 0; w < Writers; w++) idle &= !writer_busy[w] && !writer_reserved[w];
        for (int r = 0; r < Readers; r++) idle &= reads[r].size() == 0;
        if (idle) begin
          phase = PhaseSettle;
          phase_cycles = 0;
        end else if (phase_cycles > DrainLimit) begin
          fail($sformatf("drain did not finish, %0d cells queued", model.queued()));
          phase = PhaseDone;
        end
      end
      PhaseSettle: begin
        if (phase_cycles >= SettleCycles) begin
          phase = PhaseRegisters;
          phase_cycles = 0;
        end
      end
      PhaseRegisters: begin
        if (phase_cycles >= 14) phase = PhaseDone;
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    $display("hits: same %0d fresh %0d repeat %0d partial %0d refused %0d skip %0d full %0d",
             hits[HitSame], hits[HitFresh], hits[HitRepeat], hits[HitPartial], hits[HitRefused],
             hits[HitSkip], hits[HitFull]);
    $display("hits: reset %0d sbe beats %0d dbe cells %0d mid-cell dbe %0d bad beats %0d",
             hits[HitReset], hits[HitSbe], hits[HitDbe], hits[HitMidCell], hits[HitBad]);
    $display("hits: recycled rows %0d all ports busy %0d leak events %0d", hits[HitRecycle],
             hits[HitAllBusy], hits[HitLeak]);
    $display("cells written %0d read %0d, sbe words %0d dbe cells %0d dbe words %0d",
             cells_written, cells_read, model.sbe_words, model.dbe_cells, model.dbe_words);
    for (int h = 0; h < HitCount; h++) begin
      if (hits[h] < needs[h]) begin
        hit_e hit = hit_e'(h);
        fail($sformatf("%s reached %0d times, the test needs %0d", hit.name(), hits[h], needs[h]));
      end
    end
    if (cells_read < 100) fail($sformatf("only %0d cells read", cells_read));
    if (errors == 0) begin
      $display("PASS tb_cell_buffer test=%s", test_name);
    end else begin
      $display("FAIL tb_cell_buffer test=%s errors=%0d", test_name, errors);
      $fatal(1, "test %s failed", test_name);
    end
  endfunction

  initial begin
    model = new(Queues, Capacity, OutputMode);
    errors = 0;
    cells_written = 0;
    cells_read = 0;
    for (int h = 0; h < HitCount; h++) hits[h] = 0;
    for (int c = 0; c < 64; c++) event_count[c] = 0;
    configure();
    clear_state();
    rst = 1'b1;
    phase = PhaseTraffic;
    phase_cycles = 0;
    cycle = 0;
    reset_hold = 4;
    reset_seen = 0;
    reset_at = -1;
    resets_done = 0;
    total_cycles = 0;
  end

  always @(negedge clk) begin
    if (sbe_percent + dbe_percent > 0) inject_errors();
    if (leak) inject_leaks();
  end

  always @(posedge clk) begin
    total_cycles++;
    if (rst) begin
      reset_seen++;
      if (reset_seen > 1) begin
        for (int w = 0; w < Writers; w++) begin
          if (wr_reserve_ready[w] !== 1'b0) begin
            fail($sformatf("writer %0d reserve_ready in reset cycle %0d", w, reset_seen));
          end
        end
        for (int r = 0; r < Readers; r++) begin
          if (rd_grant[r] !== 1'b0) begin
            fail($sformatf("reader %0d granted in reset cycle %0d", r, reset_seen));
          end
          if (rd_valid[r] !== 1'b0)
            fail($sformatf("reader %0d valid in reset cycle %0d", r, reset_seen));
        end
        if (regs.rsp_valid !== 1'b0) fail("register response in reset");
        if (events.valid !== 1'b0) fail("event in reset");
      end
      clear_state();
      cycle = -1;
      reset_hold--;
      if (reset_hold <= 0) begin
        rst <= 1'b0;
        reset_seen = 0;
        drive_idle();
        if (resets_done > 0) begin
          // first cycle after reset: reservations, a write start, a request and a counter read
          drive_next(0, 1);
          request_register(IndSpace, IndInstance, ItemSbe, 0);
          hits[HitReset]++;
        end else begin
          drive_next(0, 0);
        end
      end else if (resets_done > 0) begin
        drive_noise();
      end else begin
        drive_idle();
      end
    end else begin
      bit writer_starting;
      int read_lane;
      event_code_e expected_event;
      writer_starting = 0;
      expected_event  = next_event;
      for (int w = 0; w < Writers; w++) writer_starting |= wr_valid[w] && wr_first[w];
      check_busy();
      check_status();
      check_reads();
      read_lane = check_grants(writer_starting);
      check_writes(read_lane);
      check_events(expected_event);
      check_registers();
      next_phase();

      if (resets_done < resets_planned && phase == PhaseTraffic && reset_at < 0) begin
        reset_at = cycle + $urandom_range(150, 400);
      end
      if (cycle == reset_at) begin
        rst <= 1'b1;
        reset_hold = $urandom_range(2, 5);
        reset_at   = -1;
        resets_done++;
        phase_cycles = 0;
        drive_noise();
      end else if (phase == PhaseDone) begin
        report();
        $finish;
      end else begin
        drive_next((int'(slot_cycle) + 1) % SlotCycles, 0);
        if (phase == PhaseRegisters) begin
          case (phase_cycles)
            1: request_register(IndSpace, IndInstance, ItemSbe, 0);
            2: request_register(IndSpace, IndInstance, ItemDbe, 0);
            3: request_register(IndSpace, IndInstance, ItemLeak, 0);
            5: request_register(IndSpace, IndInstance, 4'd3, 0);
            6: request_register(IndSpace, IndInstance, ItemSbe, 1);
            7: request_register(IndSpace, IndInstance, ItemSbe, 0);
            8: request_register(4'(IndFault), IndInstance, ItemSbe, 0);
            9: request_register(IndSpace, IndInstance ^ 1, ItemSbe, 0);
            default: ;
          endcase
        end
      end
      if (errors >= MaxErrors) begin
        report();
        $finish;
      end
    end
    cycle++;
    if (total_cycles > CycleLimit) begin
      fail("cycle limit reached");
      report();
      $finish;
    end
  end

endmodule
