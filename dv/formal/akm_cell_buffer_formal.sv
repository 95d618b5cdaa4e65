module akm_cell_buffer_formal
  import akm_pkg::*;
#(
    parameter  int Writers           = 2,
    parameter  int Readers           = 2,
    parameter  int Queues            = 2,
    parameter  int Capacity          = 4,
    parameter  int TagWidth          = 2,
    parameter  bit OutputMode        = 1'b0,
    parameter  int WriterPhaseOffset = 0,
    parameter  int ReaderPhaseOffset = 0,
    localparam int QueueWidth        = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int RowWidth          = $clog2(Capacity / 2),
    localparam int CellWidth         = RowWidth + 1,
    localparam int CountWidth        = $clog2(Capacity + 1),
    localparam int SumWidth          = $clog2(2 * Capacity + Readers + 1),
    localparam int RowsPerLane       = Capacity / 2,
    localparam int CellIds           = 2 * RowsPerLane
) (
    input logic                    clk,
    input logic                    rst,
    input logic [     Writers-1:0] wr_valid,
    input logic [     Writers-1:0] wr_first,
    input logic [     Writers-1:0] wr_reserve,
    input logic [     Writers-1:0] wr_bad,
    input logic [  QueueWidth-1:0] wr_queue  [Writers],
    input logic [    TagWidth-1:0] wr_tag    [Writers],
    input logic [   BeatWidth-1:0] wr_data   [Writers],
    input logic [     Readers-1:0] rd_request,
    input logic [  QueueWidth-1:0] rd_queue  [Readers],
    input logic                    req_valid,
    input logic                    req_write,
    input logic [IndAddrWidth-1:0] req_addr,
    input logic [IndDataWidth-1:0] req_wdata
);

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

  logic [Writers-1:0] reserve_ready;
  logic [Readers-1:0] rd_grant;
  logic [Readers-1:0] out_valid;
  logic [Readers-1:0] out_first;
  logic [Readers-1:0] out_last;
  logic [TagWidth-1:0] out_tag[Readers];

  for (genvar writer = 0; writer < Writers; writer++) begin : gen_writer_port
    assign write_port[writer].valid   = wr_valid[writer];
    assign write_port[writer].first   = wr_first[writer];
    assign write_port[writer].reserve = wr_reserve[writer];
    assign write_port[writer].bad     = wr_bad[writer];
    assign write_port[writer].queue   = wr_queue[writer];
    assign write_port[writer].tag     = wr_tag[writer];
    assign write_port[writer].data    = wr_data[writer];
    assign reserve_ready[writer]      = write_port[writer].reserve_ready;
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_reader_port
    assign read_port[reader].request = rd_request[reader];
    assign read_port[reader].queue   = rd_queue[reader];
    assign rd_grant[reader]          = read_port[reader].grant;
    assign out_valid[reader]         = read_port[reader].valid;
    assign out_first[reader]         = read_port[reader].first;
    assign out_last[reader]          = read_port[reader].last;
    assign out_tag[reader]           = read_port[reader].tag;
  end

  assign regs.req_valid = req_valid;
  assign regs.req_write = req_write;
  assign regs.req_addr  = req_addr;
  assign regs.req_wdata = req_wdata;

  akm_cell_buffer #(
      .Writers          (Writers),
      .Readers          (Readers),
      .Queues           (Queues),
      .Capacity         (Capacity),
      .TagWidth         (TagWidth),
      .OutputMode       (OutputMode),
      .WriterPhaseOffset(WriterPhaseOffset),
      .ReaderPhaseOffset(ReaderPhaseOffset)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .location      ('0),
      .instance_index('0),
      .write_port    (write_port),
      .read_port     (read_port),
      .status        (status),
      .events        (events),
      .regs          (regs)
  );

  // start from reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (rst);
  end

  logic checking;

  assign checking = reset_seen && !rst;

  // reference lists: every queue and both free lists as plain arrays in order
  logic [CellWidth-1:0] model_cell[Queues][Capacity];
  logic [TagWidth-1:0] model_tag[Queues][Capacity];
  logic [CountWidth-1:0] model_length[Queues];
  logic [RowWidth-1:0] model_free[2][RowsPerLane];
  logic [CountWidth-1:0] model_free_length[2];

  logic [CellWidth-1:0] model_cell_next[Queues][Capacity];
  logic [TagWidth-1:0] model_tag_next[Queues][Capacity];
  logic [CountWidth-1:0] model_length_next[Queues];
  logic [RowWidth-1:0] model_free_next[2][RowsPerLane];
  logic [CountWidth-1:0] model_free_length_next[2];

  // a dequeue sees the queue before this cycle's enqueue
  always_comb begin
    for (int queue = 0; queue < Queues; queue++) begin
      logic [CountWidth-1:0] kept;
      kept = model_length[queue];
      for (int place = 0; place < Capacity; place++) begin
        model_cell_next[queue][place] = model_cell[queue][place];
        model_tag_next[queue][place]  = model_tag[queue][place];
      end
      if (dut.read_ok && dut.head_queue == QueueWidth'(queue)) begin
        for (int place = 0; place + 1 < Capacity; place++) begin
          model_cell_next[queue][place] = model_cell[queue][place+1];
          model_tag_next[queue][place]  = model_tag[queue][place+1];
        end
        kept = kept - 1'b1;
      end
      if (dut.alloc_ok && dut.start_queue == QueueWidth'(queue)) begin
        for (int place = 0; place < Capacity; place++) begin
          if (kept == CountWidth'(place)) begin
            model_cell_next[queue][place] = dut.alloc_cell;
            model_tag_next[queue][place]  = dut.start_tag;
          end
        end
        kept = kept + 1'b1;
      end
      model_length_next[queue] = kept;
    end
    for (int lane = 0; lane < 2; lane++) begin
      logic [CountWidth-1:0] kept;
      kept = model_free_length[lane];
      for (int place = 0; place < RowsPerLane; place++) begin
        model_free_next[lane][place] = model_free[lane][place];
      end
      if (dut.free_pop[lane]) begin
        for (int place = 0; place + 1 < RowsPerLane; place++) begin
          model_free_next[lane][place] = model_free[lane][place+1];
        end
        kept = kept - 1'b1;
      end
      if (dut.free_push[lane]) begin
        for (int place = 0; place < RowsPerLane; place++) begin
          if (kept == CountWidth'(place))
            model_free_next[lane][place] = dut.free_cell[RowWidth-1:0];
        end
        kept = kept + 1'b1;
      end
      model_free_length_next[lane] = kept;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int queue = 0; queue < Queues; queue++) model_length[queue] <= '0;
      for (int lane = 0; lane < 2; lane++) begin
        model_free_length[lane] <= CountWidth'(RowsPerLane);
        for (int place = 0; place < RowsPerLane; place++) begin
          model_free[lane][place] <= RowWidth'(place);
        end
      end
    end else begin
      model_cell        <= model_cell_next;
      model_tag         <= model_tag_next;
      model_length      <= model_length_next;
      model_free        <= model_free_next;
      model_free_length <= model_free_length_next;
    end
  end

  // driver state
  logic [Writers-1:0] pending;
  logic [Writers-1:0] in_cell;
  logic [Writers-1:0] starting;
  logic [CountWidth-1:0] pending_count;
  logic [CountWidth-1:0] held_cells;

  for (genvar writer = 0; writer < Writers; writer++) begin : gen_writer_state
    assign starting[writer] = wr_valid[writer] && wr_first[writer];

    always_ff @(posedge clk) begin
      if (rst) begin
        pending[writer] <= 1'b0;
        in_cell[writer] <= 1'b0;
      end else begin
        if (starting[writer]) pending[writer] <= 1'b0;
        if (wr_reserve[writer] && reserve_ready[writer]) pending[writer] <= 1'b1;
        if (starting[writer]) in_cell[writer] <= 1'b1;
        else if (dut.wr_beat[writer] == BeatIndexWidth'(CellBeats - 1)) in_cell[writer] <= 1'b0;
      end
    end
  end

  always_comb begin
    pending_count = '0;
    for (int writer = 0; writer < Writers; writer++) begin
      pending_count += CountWidth'(pending[writer]);
    end
  end

  // cells started and not yet freed, which is what the pair credits bound in the om
  always_ff @(posedge clk) begin
    if (rst) held_cells <= '0;
    else held_cells <= held_cells + CountWidth'(starting != '0) - CountWidth'(dut.free_valid);
  end

  // driver rules
  always_comb begin
    for (int writer = 0; writer < Writers; writer++) begin
      if (rst) assume (!wr_valid[writer] && !wr_reserve[writer]);
      if (wr_valid[writer] && !wr_first[writer]) begin
        assume (in_cell[writer] && !dut.wr_at_start[writer]);
      end
      if (in_cell[writer] && !dut.wr_at_start[writer]) assume (wr_valid[writer]);
      if (OutputMode) begin
        assume (!wr_reserve[writer]);
        if (starting[writer]) assume (dut.wr_at_start[writer] && held_cells < Capacity);
      end else begin
        if (wr_reserve[writer]) assume (reserve_ready[writer]);
        if (wr_reserve[writer]) assume (!pending[writer] || starting[writer]);
        if (starting[writer]) assume (dut.wr_at_start[writer] && pending[writer]);
      end
    end
    for (int reader = 0; reader < Readers; reader++) begin
      if (rd_request[reader]) assume (dut.rd_at_start[reader]);
      if (rd_request[reader] && !OutputMode) assume (model_length[rd_queue[reader]] != 0);
    end
  end

  // conservation
  logic [  SumWidth-1:0] cell_sum;
  logic [CountWidth-1:0] transfer_count;

  always_comb begin
    transfer_count = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      transfer_count += CountWidth'(dut.rd_active[reader]);
    end
    cell_sum = SumWidth'(dut.free_count[0]) + SumWidth'(dut.free_count[1])
        + SumWidth'(dut.queued_count) + SumWidth'(transfer_count);
  end

  always_comb begin
    if (checking) begin
      assert (cell_sum == SumWidth'(Capacity));
      assert (!dut.start_valid || dut.alloc_ok);
      assert (!OutputMode || held_cells == CountWidth'(dut.queued_count) + transfer_count);
      for (int lane = 0; lane < 2; lane++) begin
        assert (dut.free_count[lane] == model_free_length[lane]);
        // rows reserved by admitted cells that have not started are still free
        if (OutputMode)
          assert (dut.unreserved[lane] == dut.free_count[lane]);
          else assert (dut.unreserved[lane] + pending_count == dut.free_count[lane]);
      end
    end
  end

  // ownership: every cell id is in exactly one free list, queue or reader
  logic [SumWidth-1:0] place_count[CellIds];
  logic [CellIds-1:0] model_is_free;

  always_comb begin
    for (int id = 0; id < CellIds; id++) begin
      place_count[id]   = '0;
      model_is_free[id] = 1'b0;
      for (int queue = 0; queue < Queues; queue++) begin
        for (int place = 0; place < Capacity; place++) begin
          if (place < model_length[queue] && model_cell[queue][place] == CellWidth'(id)) begin
            place_count[id] += 1'b1;
          end
        end
      end
      for (int reader = 0; reader < Readers; reader++) begin
        if (dut.rd_active[reader] && dut.rd_cell[reader] == CellWidth'(id)) begin
          place_count[id] += 1'b1;
        end
      end
      for (int place = 0; place < RowsPerLane; place++) begin
        if (place < model_free_length[id/RowsPerLane]
            && model_free[id/RowsPerLane][place] == RowWidth'(id % RowsPerLane)) begin
          place_count[id] += 1'b1;
          model_is_free[id] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      for (int id = 0; id < CellIds; id++) begin
        assert (place_count[id] == SumWidth'(1));
        assert (dut.owned[id/RowsPerLane][id%RowsPerLane] == !model_is_free[id]);
      end
      assert (!dut.double_alloc && !dut.double_free);
    end
  end

  // fifo order: a dequeue takes the oldest cell of its queue, a pop the oldest free row
  always_comb begin
    if (checking) begin
      if (dut.head_request) begin
        assert (dut.head_valid == (model_length[dut.head_queue] != 0));
      end
      if (dut.read_ok) assert (dut.head_cell == model_cell[dut.head_queue][0]);
      if (dut.alloc_ok) assert (dut.alloc_row == model_free[dut.alloc_lane][0]);
      for (int queue = 0; queue < Queues; queue++) begin
        assert (model_length[queue] <= CountWidth'(Capacity));
      end
    end
  end

  // the tag written with a cell comes back with its first beat
  logic [TagWidth-1:0] transfer_tag[Readers];
  logic [TagWidth-1:0] out_tag_expected[Readers];

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_tag
    always_ff @(posedge clk) begin
      if (rd_grant[reader]) transfer_tag[reader] <= model_tag[rd_queue[reader]][0];
      out_tag_expected[reader] <= transfer_tag[reader];
    end

    always_comb begin
      if (checking) begin
        if (dut.rd_active[reader]) begin
          assert (dut.cell_tag[dut.rd_cell[reader][RowWidth]][dut.rd_cell[reader][RowWidth-1:0]]
                  == transfer_tag[reader]);
        end
        if (dut.stage_valid[reader] && dut.stage_first[reader]) begin
          assert (!dut.stage_phantom[reader]);
          assert (dut.rd_active[reader] && dut.stage_cell[reader] == dut.rd_cell[reader]);
        end
        if (out_valid[reader] && out_first[reader]) begin
          assert (out_tag[reader] == out_tag_expected[reader]);
        end
      end
    end
  end

  // single-port banks and the reader skip
  logic [QueueWidth-1:0] request_queue;

  always_comb begin
    request_queue = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      if (dut.rd_at_start[reader]) request_queue = rd_queue[reader];
    end
  end

  always_comb begin
    if (checking) begin
      assert ((dut.bank_write & dut.bank_read) == '0);
      for (int reader = 0; reader < Readers; reader++) begin
        if (rd_grant[reader]) assert (model_length[rd_queue[reader]] != 0);
      end
      if (dut.head_request && model_length[request_queue] != 0 && !dut.read_ok) begin
        assert (OutputMode && dut.start_valid && dut.free_empty[~dut.head_lane]);
      end
    end
  end

  // list state against the reference
  for (genvar queue = 0; queue < Queues; queue++) begin : gen_list_check
    logic [CellWidth-1:0] second_cell;

    assign second_cell = (dut.u_lists.pending && dut.u_lists.pending_queue == QueueWidth'(queue))
        ? dut.u_lists.next_read_cell : dut.u_lists.second[queue];

    always_comb begin
      if (checking) begin
        assert (dut.u_lists.nonempty[queue] == (model_length[queue] != 0));
        if (model_length[queue] != 0) begin
          assert (dut.u_lists.head[queue] == model_cell[queue][0]);
          assert (dut.u_lists.tail[queue] == model_cell[queue][model_length[queue]-1]);
        end
        if (model_length[queue] > 1) assert (second_cell == model_cell[queue][1]);
        for (int place = 0; place < Capacity; place++) begin
          if (place < model_length[queue]) begin
            assert (dut.cell_tag[model_cell[queue][place][RowWidth]][
                    model_cell[queue][place][RowWidth-1:0]] == model_tag[queue][place]);
          end
        end
        for (int place = 0; place + 1 < Capacity; place++) begin
          if (place + 1 < model_length[queue]) begin
            assert (dut.u_lists.u_next.gen_flops.memory[model_cell[queue][place]]
                    == model_cell[queue][place+1]);
          end
        end
      end
    end
  end

  logic [SumWidth-1:0] model_queued;

  always_comb begin
    model_queued = '0;
    for (int queue = 0; queue < Queues; queue++) model_queued += SumWidth'(model_length[queue]);
  end

  always_comb begin
    if (checking) begin
      assert (SumWidth'(dut.queued_count) == model_queued);
      if (dut.u_lists.pending) assert (model_length[dut.u_lists.pending_queue] > 1);
    end
  end

  // free lists against the reference
  for (genvar lane = 0; lane < 2; lane++) begin : gen_free_check
    logic fresh_left;
    logic [RowWidth-1:0] fresh_row;
    logic [RowWidth-1:0] read_pointer;
    logic [RowWidth-1:0] write_pointer;
    logic bypass_valid;
    logic [RowWidth-1:0] bypass_row;
    logic [RowWidth-1:0] stored_row;
    logic [CountWidth-1:0] fresh_count;
    logic [CountWidth-1:0] stored_count;

    assign fresh_left = dut.gen_free_list[lane].u_free_list.fresh_left;
    assign fresh_row = dut.gen_free_list[lane].u_free_list.fresh_row;
    assign read_pointer = dut.gen_free_list[lane].u_free_list.read_pointer;
    assign write_pointer = dut.gen_free_list[lane].u_free_list.write_pointer;
    assign bypass_valid = dut.gen_free_list[lane].u_free_list.bypass_valid;
    assign bypass_row = dut.gen_free_list[lane].u_free_list.bypass_row;
    assign stored_row = dut.gen_free_list[lane].u_free_list.stored_row;
    assign fresh_count = fresh_left ? CountWidth'(RowsPerLane) - CountWidth'(fresh_row) : '0;
    assign stored_count = model_free_length[lane] - fresh_count;

    always_comb begin
      if (checking) begin
        assert (fresh_count <= model_free_length[lane]);
        assert (CountWidth'(write_pointer) == (CountWidth'(read_pointer) + stored_count)
                % CountWidth'(RowsPerLane));
        if (bypass_valid) assert (stored_count != 0);
        if (stored_count != 0) begin
          assert ((bypass_valid ? bypass_row : stored_row) == model_free[lane][fresh_count]);
        end
        for (int place = 0; place < RowsPerLane; place++) begin
          if (place < fresh_count) begin
            assert (model_free[lane][place] == RowWidth'(CountWidth'(fresh_row) + place));
          end else if (place < model_free_length[lane]) begin
            assert (dut.gen_free_list[lane].u_free_list.u_rows.gen_flops.memory[
                    (CountWidth'(read_pointer) + CountWidth'(place) - fresh_count)
                    % CountWidth'(RowsPerLane)] == model_free[lane][place]);
          end
        end
      end
    end
  end

  // writers and readers at one beat use different lanes, and offers never exceed the slack
  logic [CountWidth-1:0] offer_count;
  logic [ CellWidth-1:0] slack;

  always_comb begin
    offer_count = '0;
    for (int writer = 0; writer < Writers; writer++) begin
      offer_count += CountWidth'(dut.reserve_offer[writer]);
    end
    slack = (dut.unreserved[0] < dut.unreserved[1]) ? dut.unreserved[0] : dut.unreserved[1];
  end

  always_comb begin
    if (checking) begin
      assert (CellWidth'(offer_count) <= slack);
      for (int writer = 0; writer < Writers; writer++) begin
        if (dut.wr_at_start[writer]) assert (!dut.wr_active[writer]);
        for (int reader = 0; reader < Readers; reader++) begin
          if (dut.wr_beat[writer] == dut.rd_beat[reader] && dut.wr_active[writer]
              && dut.rd_active[reader]) begin
            assert (dut.wr_cell[writer][RowWidth] != dut.rd_cell[reader][RowWidth]);
          end
        end
      end
      for (int reader = 0; reader < Readers; reader++) begin
        if (dut.rd_at_start[reader]) assert (!dut.rd_active[reader]);
        assert (!dut.rd_phantom[reader]);
      end
    end
  end

  // counter-to-queue handover of the free lists and the bypasses behind it
  logic [1:0] queue_used;
  logic [1:0] handover;
  logic [1:0] bypass_pop;
  logic [1:0] read_place_push;

  for (genvar lane = 0; lane < 2; lane++) begin : gen_free_cover
    always_ff @(posedge clk) begin
      if (rst) queue_used[lane] <= 1'b0;
      else if (dut.gen_free_list[lane].u_free_list.fifo_taken) queue_used[lane] <= 1'b1;
    end

    assign handover[lane] = dut.gen_free_list[lane].u_free_list.fifo_taken && !queue_used[lane];
    assign bypass_pop[lane] = dut.gen_free_list[lane].u_free_list.fifo_taken
        && dut.gen_free_list[lane].u_free_list.bypass_valid;
    assign read_place_push[lane] = dut.gen_free_list[lane].u_free_list.fifo_taken
        && dut.gen_free_list[lane].u_free_list.push_taken
        && dut.gen_free_list[lane].u_free_list.write_pointer
        == dut.gen_free_list[lane].u_free_list.read_pointer_next;
  end

  always_comb begin
    if (checking) begin
      cover (handover[0]);
      cover (handover[1]);
      cover (bypass_pop[0]);
      cover (read_place_push[0]);
      cover (dut.u_lists.pending && dut.dequeue && dut.head_queue == dut.u_lists.pending_queue);
      // an IM lane must keep a row for every reservation, so one queue holds at
      // most Capacity - 1 cells there
      cover (model_length[0] == CountWidth'(OutputMode ? Capacity : Capacity - 1));
      if (OutputMode) cover (dut.head_request && dut.head_valid && !dut.read_ok);
      else cover (dut.unreserved[0] == '0 && pending_count != '0);
    end
  end

endmodule
