module akm_cell_buffer_checker
  import akm_pkg::*;
#(
    parameter  int Writers           = 8,
    parameter  int Readers           = 8,
    parameter  int Queues            = 64,
    parameter  int Capacity          = ImCellCapacity,
    parameter  bit OutputMode        = 1'b0,
    parameter  int WriterPhaseOffset = 0,
    parameter  int ReaderPhaseOffset = 0,
    parameter  int TagWidth          = 1,
    localparam int QueueWidth        = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int RowWidth          = $clog2(Capacity / 2),
    localparam int CellWidth         = RowWidth + 1,
    localparam int FreeWidth         = $clog2(Capacity / 2 + 1),
    localparam int QueuedWidth       = $clog2(Capacity + 1),
    localparam int SbeWidth          = $clog2(EccWords + 1)
) (
    input logic                   clk,
    input logic                   rst,
    // ports
    input logic [    Writers-1:0] wr_valid,
    input logic [    Writers-1:0] wr_first,
    input logic [    Writers-1:0] wr_reserve,
    input logic [    Writers-1:0] reserve_ready,
    input logic [ QueueWidth-1:0] wr_queue     [Writers],
    input logic [    Writers-1:0] wr_at_start,
    input logic [    Readers-1:0] rd_request,
    input logic [    Readers-1:0] rd_grant,
    input logic [ QueueWidth-1:0] rd_queue     [Readers],
    input logic [    Readers-1:0] rd_at_start,
    // cell operations of this cycle
    input logic                   start_valid,
    input logic                   alloc_ok,
    input logic [  CellWidth-1:0] alloc_cell,
    input logic                   read_ok,
    input logic [  CellWidth-1:0] head_cell,
    input logic                   free_valid,
    input logic [  CellWidth-1:0] free_cell,
    input logic [   TagWidth-1:0] start_tag,
    // state
    input logic [  FreeWidth-1:0] free_count   [      2],
    input logic [            1:0] free_empty,
    input logic [            1:0] free_pop,
    input logic [            1:0] free_push,
    input logic [QueuedWidth-1:0] queued_count,
    input logic [    Readers-1:0] rd_active,
    input logic [    Readers-1:0] rd_reading,
    input logic [  CellWidth-1:0] rd_cell_now  [Readers],
    input logic [      Banks-1:0] bank_write,
    input logic [      Banks-1:0] bank_read,
    input logic [     RowWidth:0] unreserved   [      2],
    input logic [    Readers-1:0] out_valid,
    input logic [    Readers-1:0] out_first,
    input logic [   TagWidth-1:0] out_tag      [Readers],

    input logic                    double_alloc,
    input logic                    double_free,
    input logic                    empty_read,
    input logic [    SbeWidth-1:0] sbe_count    [Readers],
    input logic [     Readers-1:0] dbe_cell,
    input logic                    event_valid,
    input logic [DroppedWidth-1:0] event_dropped
);

  localparam int RowsPerLane = Capacity / 2;
  localparam int CellSlots = 1 << CellWidth;
  localparam int SumWidth = $clog2(2 * Capacity + Readers + 1);
  localparam int CountWidth = $clog2(Capacity + 1);

  // reference model
  typedef enum logic [1:0] {
    CellFree,
    CellQueued,
    CellTransfer
  } cell_place_e;

  logic [CellWidth-1:0] model_queue[Queues][$];
  logic [TagWidth-1:0] model_tags[Queues][$];
  cell_place_e model_place[CellSlots];
  logic [TagWidth-1:0] read_tag[Readers];
  logic [TagWidth-1:0] read_tag_late[Readers];
  logic [Readers-1:0] read_first;
  logic [Readers-1:0] read_first_late;
  logic [CellSlots-1:0] model_owned;
  logic [CountWidth-1:0] model_size[Queues];
  logic [CellWidth-1:0] model_head[Queues];
  logic [CountWidth-1:0] model_reserved;
  logic [Writers-1:0] model_pending;
  logic [Writers-1:0] model_in_cell;
  logic [CountWidth-1:0] model_free[2];
  int unsigned beats_left[Writers];

  logic [QueueWidth-1:0] start_queue_model;
  logic [QueueWidth-1:0] read_queue_model;
  logic read_request_model;

  always_comb begin
    start_queue_model  = '0;
    read_queue_model   = '0;
    read_request_model = 1'b0;
    for (int writer = 0; writer < Writers; writer++) begin
      if (wr_at_start[writer]) start_queue_model = wr_queue[writer];
    end
    for (int reader = 0; reader < Readers; reader++) begin
      if (rd_at_start[reader]) begin
        read_queue_model   = rd_queue[reader];
        read_request_model = rd_request[reader];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (int queue = 0; queue < Queues; queue++) begin
        model_queue[queue].delete();
        model_tags[queue].delete();
        model_size[queue] = '0;
        model_head[queue] = '0;
      end
      model_owned = '0;
      for (int id = 0; id < CellSlots; id++) model_place[id] = CellFree;
      read_first      = '0;
      read_first_late = '0;
      model_reserved  = '0;
      model_pending   = '0;
      model_in_cell   = '0;
      model_free[0]   = CountWidth'(RowsPerLane);
      model_free[1]   = CountWidth'(RowsPerLane);
      for (int writer = 0; writer < Writers; writer++) beats_left[writer] = 0;
    end else begin
      // the tag of a dequeued cell comes back with its first beat two cycles later
      read_first_late = read_first;
      read_first      = '0;
      for (int reader = 0; reader < Readers; reader++) begin
        read_tag_late[reader] = read_tag[reader];
      end

      // dequeue sees the queue before this cycle's enqueue
      if (read_ok && int'(read_queue_model) < Queues
          && model_queue[read_queue_model].size() != 0) begin
        model_place[model_queue[read_queue_model][0]] = CellTransfer;
        for (int reader = 0; reader < Readers; reader++) begin
          if (rd_grant[reader]) begin
            read_first[reader] = 1'b1;
            read_tag[reader]   = model_tags[read_queue_model][0];
          end
        end
        void'(model_queue[read_queue_model].pop_front());
        void'(model_tags[read_queue_model].pop_front());
      end
      if (alloc_ok && int'(start_queue_model) < Queues) begin
        model_queue[start_queue_model].push_back(alloc_cell);
        model_tags[start_queue_model].push_back(start_tag);
        model_place[alloc_cell] = CellQueued;
        model_owned[alloc_cell] = 1'b1;
        model_free[alloc_cell[RowWidth]]--;
      end
      if (free_valid && model_owned[free_cell]) begin
        model_place[free_cell] = CellFree;
        model_owned[free_cell] = 1'b0;
        model_free[free_cell[RowWidth]]++;
      end
      for (int queue = 0; queue < Queues; queue++) begin
        model_size[queue] = CountWidth'(model_queue[queue].size());
        model_head[queue] = (model_queue[queue].size() != 0) ? model_queue[queue][0] : '0;
      end

      // reservations and cells in progress
      for (int writer = 0; writer < Writers; writer++) begin
        if (wr_at_start[writer] && wr_valid[writer] && wr_first[writer]) begin
          if (!OutputMode && model_reserved != '0) model_reserved--;
          model_pending[writer] = 1'b0;
          model_in_cell[writer] = 1'b1;
          beats_left[writer]    = CellBeats - 1;
        end else if (beats_left[writer] != 0) begin
          beats_left[writer]--;
          if (beats_left[writer] == 0) model_in_cell[writer] = 1'b0;
        end
      end
      for (int writer = 0; writer < Writers; writer++) begin
        if (!OutputMode && wr_reserve[writer] && reserve_ready[writer]) begin
          model_reserved++;
          model_pending[writer] = 1'b1;
        end
      end
    end
  end

  logic [SumWidth-1:0] design_sum;
  logic [ Readers-1:0] reader_bits;

  always_comb begin
    reader_bits = rd_active;
    design_sum  = SumWidth'(free_count[0]) + SumWidth'(free_count[1]) + SumWidth'(queued_count);
    for (int reader = 0; reader < Readers; reader++) begin
      design_sum += SumWidth'(reader_bits[reader]);
    end
  end

  // the model resets at the same edges as the design, and properties look at cycles whose
  // sampled reset is low, because the drivers may do anything while reset is high

  // banks
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_check
    assert property (@(posedge clk) disable iff (rst)
        !rst |-> !(bank_write[bank] && bank_read[bank]))
    else $error("bank %0d written and read in one cycle", bank);
  end

  // ownership of read cells
  for (genvar reader = 0; reader < Readers; reader++) begin : gen_reader_check
    assert property (@(posedge clk) disable iff (rst)
        !rst && rd_reading[reader] |-> model_owned[rd_cell_now[reader]])
    else $error("reader %0d reads cell %0h that is not owned", reader, rd_cell_now[reader]);

    assert property (@(posedge clk) disable iff (rst)
        !rst && rd_request[reader] |-> rd_at_start[reader])
    else $error("reader %0d requests outside its beat-0 cycle", reader);

    assert property (@(posedge clk) disable iff (rst)
        !rst && rd_grant[reader] |-> rd_request[reader] && rd_at_start[reader])
    else $error("reader %0d granted without a request", reader);

    if (!OutputMode) begin : gen_im
      assert property (@(posedge clk) disable iff (rst)
          !rst && rd_request[reader] && rd_at_start[reader] |->
          int'(rd_queue[reader]) < Queues && model_size[rd_queue[reader]] != '0)
      else $error("reader %0d requests empty queue %0d", reader, rd_queue[reader]);
    end else begin : gen_om
      assert property (@(posedge clk) disable iff (rst)
          !rst && rd_grant[reader] |-> int'(rd_queue[reader]) < Queues
          && model_size[rd_queue[reader]] != '0)
      else $error("reader %0d granted on empty queue %0d", reader, rd_queue[reader]);
    end
  end

  // every owned cell is in exactly one place: its queue or the reader that moves it
  for (genvar reader = 0; reader < Readers; reader++) begin : gen_place_check
    assert property (@(posedge clk) disable iff (rst)
        !rst && rd_reading[reader] && !rd_at_start[reader]
        |-> model_place[rd_cell_now[reader]] == CellTransfer)
    else $error("reader %0d moves cell %0h that is not in transfer", reader, rd_cell_now[reader]);

    for (genvar other = reader + 1; other < Readers; other++) begin : gen_pair
      assert property (@(posedge clk) disable iff (rst)
          !rst && rd_active[reader] && rd_active[other]
          |-> rd_cell_now[reader] != rd_cell_now[other])
      else $error("readers %0d and %0d move one cell %0h", reader, other, rd_cell_now[reader]);
    end

    assert property (@(posedge clk) disable iff (rst)
        !rst && read_first_late[reader] && out_valid[reader] && out_first[reader]
        |-> out_tag[reader] == read_tag_late[reader])
    else
      $error(
          "reader %0d returns tag %0h, expected %0h", reader, out_tag[reader], read_tag_late[reader]
      );

    assert property (@(posedge clk) disable iff (rst)
        !rst && read_first_late[reader] |-> out_valid[reader] && out_first[reader])
    else $error("reader %0d does not start the cell it was granted", reader);
  end

  assert property (@(posedge clk) disable iff (rst)
      !rst && free_valid |-> model_place[free_cell] == CellTransfer)
  else $error("cell %0h freed while not in transfer", free_cell);

  assert property (@(posedge clk) disable iff (rst)
      !rst && alloc_ok |-> model_place[alloc_cell] == CellFree)
  else $error("cell %0h allocated while queued or in transfer", alloc_cell);

  // fifo order
  assert property (@(posedge clk) disable iff (rst)
      !rst && read_ok |-> int'(read_queue_model) < Queues && model_size[read_queue_model] != '0
      && head_cell == model_head[read_queue_model])
  else
    $error(
        "queue %0d dequeues cell %0h, expected %0h",
        read_queue_model,
        head_cell,
        model_head[read_queue_model]
    );

  assert property (@(posedge clk) disable iff (rst)
      !rst && read_request_model && int'(read_queue_model) < Queues
      && model_size[read_queue_model] != '0
      && !(OutputMode && start_valid && free_empty[~head_cell[RowWidth]]) |-> read_ok)
  else $error("request for non-empty queue %0d not served", read_queue_model);

  // allocation and freeing
  assert property (@(posedge clk) disable iff (rst) !rst && alloc_ok |-> !model_owned[alloc_cell])
  else $error("cell %0h allocated while owned", alloc_cell);

  assert property (@(posedge clk) disable iff (rst) !rst && free_valid |-> model_owned[free_cell])
  else $error("cell %0h freed while not owned", free_cell);

  // conservation
  assert property (@(posedge clk) disable iff (rst) !rst |-> design_sum == SumWidth'(Capacity))
  else $error("free, queued and in-transfer cells sum to %0d", design_sum);

  assert property (@(posedge clk) disable iff (rst)
      !rst |-> CountWidth'(free_count[0]) == model_free[0]
      && CountWidth'(free_count[1]) == model_free[1])
  else
    $error(
        "free rows %0d and %0d, expected %0d and %0d",
        free_count[0],
        free_count[1],
        model_free[0],
        model_free[1]
    );

  // lost events, counted from the faults that raise them
  localparam int RaisedWidth = $clog2(2 * Readers + 5);

  logic [RaisedWidth-1:0] fault_raised_q;
  logic [RaisedWidth-1:0] ecc_raised;
  logic [RaisedWidth-1:0] raised_q;
  logic                   sum_wrong_q;
  logic                   sum_wrong_late_q;
  logic                   sum_wrong_seen_q;
  logic                   sum_wrong_onset;

  always_comb begin
    ecc_raised = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      ecc_raised += RaisedWidth'(sbe_count[reader] != '0) + RaisedWidth'(dbe_cell[reader]);
    end
  end

  assign sum_wrong_onset = sum_wrong_late_q && !sum_wrong_seen_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_raised_q   <= '0;
      raised_q         <= '0;
      sum_wrong_q      <= 1'b0;
      sum_wrong_late_q <= 1'b0;
      sum_wrong_seen_q <= 1'b0;
    end else begin
      fault_raised_q <= RaisedWidth'(double_alloc) + RaisedWidth'(double_free)
          + RaisedWidth'(empty_read);
      raised_q <= fault_raised_q + ecc_raised + RaisedWidth'(sum_wrong_onset);
      sum_wrong_q <= design_sum != SumWidth'(Capacity);
      sum_wrong_late_q <= sum_wrong_q;
      sum_wrong_seen_q <= sum_wrong_late_q;
    end
  end

  assert property (@(posedge clk) disable iff (rst) !rst |-> event_valid == (raised_q != '0))
  else $error("event reported %0d with %0d events raised", event_valid, raised_q);

  assert property (@(posedge clk) disable iff (rst)
      !rst |-> event_dropped == DroppedWidth'(raised_q) - DroppedWidth'(event_valid))
  else
    $error(
        "%0d events lost with %0d raised and %0d reported", event_dropped, raised_q, event_valid
    );

  // free lists
  for (genvar lane = 0; lane < 2; lane++) begin : gen_free_check
    assert property (@(posedge clk) disable iff (rst) !rst && free_pop[lane] |-> !free_empty[lane])
    else $error("lane %0d free list popped while empty", lane);

    assert property (@(posedge clk) disable iff (rst)
        !rst && free_push[lane] |-> free_count[lane] != FreeWidth'(RowsPerLane))
    else $error("lane %0d free list pushed while full", lane);
  end

  // a starting writer always finds a row
  assert property (@(posedge clk) disable iff (rst)
      !rst && start_valid && read_ok |-> !free_empty[~head_cell[RowWidth]])
  else $error("writer forced into a full lane");

  assert property (@(posedge clk) disable iff (rst)
      !rst && start_valid && int'(start_queue_model) < Queues |-> alloc_ok)
  else $error("starting cell for queue %0d not allocated", start_queue_model);

  // reservations
  if (!OutputMode) begin : gen_reserve_check
    assert property (@(posedge clk) disable iff (rst)
        !rst |-> model_reserved <= CountWidth'(free_count[0])
        && model_reserved <= CountWidth'(free_count[1]))
    else
      $error(
          "%0d reservations exceed free rows %0d and %0d",
          model_reserved,
          free_count[0],
          free_count[1]
      );

    // rows held by reservations are exactly the free rows that are not offered
    for (genvar lane = 0; lane < 2; lane++) begin : gen_unreserved
      assert property (@(posedge clk) disable iff (rst)
          !rst |-> CountWidth'(unreserved[lane]) + model_reserved == CountWidth'(free_count[lane]))
      else
        $error(
            "lane %0d has %0d unreserved rows, %0d free and %0d reserved",
            lane,
            unreserved[lane],
            free_count[lane],
            model_reserved
        );
    end

    for (genvar writer = 0; writer < Writers; writer++) begin : gen_writer_reserve
      assert property (@(posedge clk) disable iff (rst)
          !rst && wr_reserve[writer] |-> reserve_ready[writer])
      else $error("writer %0d reserves without reserve_ready", writer);

      assert property (@(posedge clk) disable iff (rst)
          !rst && wr_reserve[writer] && reserve_ready[writer] |-> !model_pending[writer]
          || (wr_at_start[writer] && wr_valid[writer] && wr_first[writer]))
      else $error("writer %0d holds two reservations", writer);

      assert property (@(posedge clk) disable iff (rst)
          !rst && wr_at_start[writer] && wr_valid[writer] && wr_first[writer]
          |-> model_pending[writer])
      else $error("writer %0d starts a cell without a reservation", writer);
    end
  end

  // writer beats
  for (genvar writer = 0; writer < Writers; writer++) begin : gen_writer_check
    assert property (@(posedge clk) disable iff (rst)
        !rst && wr_valid[writer] && wr_first[writer] |-> wr_at_start[writer])
    else $error("writer %0d starts outside its beat-0 cycle", writer);

    assert property (@(posedge clk) disable iff (rst)
        !rst && wr_valid[writer] && !wr_first[writer]
        |-> model_in_cell[writer] && !wr_at_start[writer])
    else $error("writer %0d beat outside a cell", writer);

    assert property (@(posedge clk) disable iff (rst)
        !rst && model_in_cell[writer] && !wr_at_start[writer] |-> wr_valid[writer])
    else $error("writer %0d misses a beat", writer);
  end

endmodule
