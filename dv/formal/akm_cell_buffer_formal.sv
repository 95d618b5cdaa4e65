module akm_cell_buffer_formal
  import akm_pkg::*;
#(
    parameter  int Writers    = 2,
    parameter  int Readers    = 2,
    parameter  int Queues     = 2,
    parameter  int Capacity   = 4,
    parameter  int TagWidth   = 2,
    localparam int QueueWidth = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int RowWidth   = $clog2(Capacity / 2),
    localparam int CellWidth  = RowWidth + 1,
    localparam int CountWidth = $clog2(Capacity + 1),
    localparam int SumWidth   = $clog2(2 * Capacity + Readers + 1)
) (
    input logic                    clk,
    input logic                    rst,
    input logic [     Writers-1:0] wr_valid,
    input logic [     Writers-1:0] wr_first,
    input logic [     Writers-1:0] wr_reserve,
    input logic [     Writers-1:0] wr_bad,
    input logic [  QueueWidth-1:0] wr_queue    [Writers],
    input logic [    TagWidth-1:0] wr_tag      [Writers],
    input logic [   BeatWidth-1:0] wr_data     [Writers],
    input logic [     Readers-1:0] rd_request,
    input logic [  QueueWidth-1:0] rd_queue    [Readers],
    input logic                    req_valid,
    input logic                    req_write,
    input logic [IndAddrWidth-1:0] req_addr,
    input logic [IndDataWidth-1:0] req_wdata,
    input logic [   CellWidth-1:0] tracked_cell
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
    assign out_tag[reader]           = read_port[reader].tag;
  end

  assign regs.req_valid = req_valid;
  assign regs.req_write = req_write;
  assign regs.req_addr  = req_addr;
  assign regs.req_wdata = req_wdata;

  akm_cell_buffer #(
      .Writers   (Writers),
      .Readers   (Readers),
      .Queues    (Queues),
      .Capacity  (Capacity),
      .TagWidth  (TagWidth),
      .OutputMode(1'b0)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .write_port(write_port),
      .read_port (read_port),
      .status    (status),
      .events    (events),
      .regs      (regs)
  );

  // start from reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // the tracked cell is any cell, held for the whole trace
  logic [CellWidth-1:0] tracked_cell_start;

  always_ff @(posedge clk) begin
    tracked_cell_start <= tracked_cell;
  end

  always_comb begin
    if (!reset_seen)
      assume (rst);
      else assume (tracked_cell == tracked_cell_start);
  end

  // driver state
  logic [Writers-1:0] pending;
  logic [Writers-1:0] in_cell;
  logic [Writers-1:0] starting;
  logic [CountWidth-1:0] occupancy[Queues];
  logic [Queues-1:0] enqueue_hit;
  logic [Queues-1:0] dequeue_hit;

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
    enqueue_hit = '0;
    dequeue_hit = '0;
    for (int writer = 0; writer < Writers; writer++) begin
      if (starting[writer]) enqueue_hit[wr_queue[writer]] = 1'b1;
    end
    for (int reader = 0; reader < Readers; reader++) begin
      if (rd_grant[reader]) dequeue_hit[rd_queue[reader]] = 1'b1;
    end
  end

  for (genvar queue = 0; queue < Queues; queue++) begin : gen_occupancy
    always_ff @(posedge clk) begin
      if (rst) occupancy[queue] <= '0;
      else occupancy[queue] <= occupancy[queue] + enqueue_hit[queue] - dequeue_hit[queue];
    end
  end

  // driver rules
  always_comb begin
    for (int writer = 0; writer < Writers; writer++) begin
      if (rst) assume (!wr_valid[writer] && !wr_reserve[writer]);
      if (wr_reserve[writer]) assume (reserve_ready[writer]);
      if (wr_reserve[writer]) assume (!pending[writer] || starting[writer]);
      if (starting[writer]) assume (dut.wr_at_start[writer] && pending[writer]);
      if (wr_valid[writer] && !wr_first[writer]) begin
        assume (in_cell[writer] && !dut.wr_at_start[writer]);
      end
      if (in_cell[writer] && !dut.wr_at_start[writer]) assume (wr_valid[writer]);
    end
    for (int reader = 0; reader < Readers; reader++) begin
      if (rd_request[reader]) assume (dut.rd_at_start[reader] && occupancy[rd_queue[reader]] != 0);
    end
  end

  // conservation
  logic [SumWidth-1:0] cell_sum;

  always_comb begin
    cell_sum = SumWidth'(dut.free_count[0]) + SumWidth'(dut.free_count[1])
        + SumWidth'(dut.queued_count);
    for (int reader = 0; reader < Readers; reader++) begin
      cell_sum += SumWidth'(dut.rd_active[reader]);
    end
  end

  always_comb begin
    if (reset_seen && !rst) begin
      assert (cell_sum == SumWidth'(Capacity));
      assert (!dut.start_valid || dut.alloc_ok);
    end
  end

  // tracked cell
  typedef enum logic [1:0] {
    CellFree,
    CellQueued,
    CellTransfer
  } cell_state_e;

  cell_state_e tracked_state;
  logic [QueueWidth-1:0] tracked_queue;
  logic [CountWidth-1:0] tracked_position;
  logic [TagWidth-1:0] tracked_tag;
  logic [CountWidth-1:0] enqueue_count[Queues];
  logic [CountWidth-1:0] dequeue_count[Queues];
  logic tracked_alloc;
  logic tracked_dequeue;
  logic tracked_free;
  logic [Readers-1:0] tracked_out;

  assign tracked_alloc = dut.alloc_ok && dut.alloc_cell == tracked_cell;
  assign tracked_dequeue = dut.read_ok && dut.head_cell == tracked_cell;
  assign tracked_free = dut.free_valid && dut.free_cell == tracked_cell;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_state    <= CellFree;
      tracked_queue    <= '0;
      tracked_position <= '0;
      tracked_tag      <= '0;
    end else begin
      if (tracked_alloc) begin
        tracked_state    <= CellQueued;
        tracked_queue    <= dut.start_queue;
        tracked_position <= enqueue_count[dut.start_queue];
        tracked_tag      <= dut.start_tag;
      end
      if (tracked_dequeue) tracked_state <= CellTransfer;
      if (tracked_free) tracked_state <= CellFree;
    end
  end

  for (genvar queue = 0; queue < Queues; queue++) begin : gen_order_count
    always_ff @(posedge clk) begin
      if (rst) begin
        enqueue_count[queue] <= '0;
        dequeue_count[queue] <= '0;
      end else begin
        if (dut.alloc_ok && dut.start_queue == QueueWidth'(queue)) begin
          enqueue_count[queue] <= enqueue_count[queue] + 1'b1;
        end
        if (dut.read_ok && dut.head_queue == QueueWidth'(queue)) begin
          dequeue_count[queue] <= dequeue_count[queue] + 1'b1;
        end
      end
    end
  end

  // the cell that a reader delivers two cycles after its beat-0 read
  for (genvar reader = 0; reader < Readers; reader++) begin : gen_tracked_out
    logic [1:0] read_tracked;

    always_ff @(posedge clk) begin
      if (rst) begin
        read_tracked <= '0;
      end else begin
        read_tracked <= {read_tracked[0], rd_grant[reader] && tracked_dequeue};
      end
    end

    assign tracked_out[reader] = read_tracked[1];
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
    if (reset_seen && !rst) begin
      cover (handover[0]);
      cover (handover[1]);
      cover (bypass_pop[0]);
      cover (read_place_push[0]);
      cover (dut.u_lists.pending && dut.dequeue && dut.head_queue == dut.u_lists.pending_queue);
    end
  end

  always_comb begin
    if (reset_seen && !rst) begin
      // nothing duplicated: the cell moves free, queued, in transfer, free
      if (tracked_alloc) assert (tracked_state == CellFree);
      if (tracked_dequeue) assert (tracked_state == CellQueued);
      if (tracked_free) assert (tracked_state == CellTransfer);
      assert (dut.owned[tracked_cell[RowWidth]][tracked_cell[RowWidth-1:0]]
              == (tracked_state != CellFree));

      // fifo order: the cell leaves its queue at the position it entered
      if (tracked_dequeue) begin
        assert (dut.head_queue == tracked_queue);
        assert (dequeue_count[tracked_queue] == tracked_position);
      end
      if (tracked_state == CellQueued && dut.read_ok && dut.head_queue == tracked_queue
          && dequeue_count[tracked_queue] == tracked_position) begin
        assert (dut.head_cell == tracked_cell);
      end

      // the tag written with the cell comes back with its first beat
      for (int reader = 0; reader < Readers; reader++) begin
        if (tracked_out[reader]) begin
          assert (out_valid[reader] && out_first[reader] && out_tag[reader] == tracked_tag);
        end
      end
    end
  end

endmodule
