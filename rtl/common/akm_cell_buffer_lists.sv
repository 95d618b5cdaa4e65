module akm_cell_buffer_lists #(
    parameter  int Queues      = 64,
    parameter  int RowsPerLane = 256,
    localparam int QueueWidth  = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int RowWidth    = (RowsPerLane > 1) ? $clog2(RowsPerLane) : 1,
    localparam int CellWidth   = RowWidth + 1,
    localparam int QueuedWidth = $clog2(2 * RowsPerLane + 1)
) (
    input  logic                   clk,
    input  logic                   rst,
    // enqueue at a writer's beat 0
    input  logic                   enqueue,
    input  logic [ QueueWidth-1:0] enqueue_queue,
    input  logic [  CellWidth-1:0] enqueue_cell,
    // head of the queue that the starting reader asks for
    input  logic [ QueueWidth-1:0] lookup_queue,
    output logic                   lookup_valid,
    output logic [  CellWidth-1:0] lookup_cell,
    // dequeue of that head
    input  logic                   dequeue,
    output logic [QueuedWidth-1:0] queued_count
);

  localparam int CellIds = 1 << CellWidth;

  logic [Queues-1:0] nonempty;
  logic [CellWidth-1:0] head[Queues];
  logic [CellWidth-1:0] tail[Queues];
  logic [CellWidth-1:0] second[Queues];
  logic pending;
  logic [QueueWidth-1:0] pending_queue;
  logic [CellWidth-1:0] next_read_cell;

  logic lookup_in_range;
  logic enqueue_in_range;
  logic [CellWidth-1:0] lookup_tail;
  logic [CellWidth-1:0] lookup_second;
  logic dequeue_single;
  logic dequeue_double;
  logic next_read;
  logic [CellWidth-1:0] enqueue_head;
  logic [CellWidth-1:0] enqueue_tail;
  logic enqueue_nonempty;
  logic enqueue_single;
  logic next_write;

  if ((1 << QueueWidth) == Queues) begin : gen_full_range
    assign lookup_in_range  = 1'b1;
    assign enqueue_in_range = 1'b1;
  end else begin : gen_part_range
    assign lookup_in_range  = (lookup_queue < QueueWidth'(Queues));
    assign enqueue_in_range = (enqueue_queue < QueueWidth'(Queues));
  end

  // head lookup
  // The second cell of every queue is kept in flops, and the next pointer
  // behind it is fetched when the queue is dequeued. For one cycle after that
  // fetch the second cell of that queue is the register file output.
  assign lookup_valid     = lookup_in_range && nonempty[lookup_queue];
  assign lookup_cell      = head[lookup_queue];
  assign lookup_tail      = tail[lookup_queue];
  assign lookup_second    = (pending && pending_queue == lookup_queue) ? next_read_cell
      : second[lookup_queue];
  assign dequeue_single   = (lookup_cell == lookup_tail);
  assign dequeue_double   = !dequeue_single && (lookup_second == lookup_tail);
  assign next_read        = dequeue && !dequeue_single && !dequeue_double;

  assign enqueue_head     = head[enqueue_queue];
  assign enqueue_tail     = tail[enqueue_queue];
  assign enqueue_nonempty = nonempty[enqueue_queue];
  assign enqueue_single   = enqueue_nonempty && (enqueue_head == enqueue_tail);
  assign next_write       = enqueue && enqueue_in_range && enqueue_nonempty;

  // per-queue head, second cell and tail
  for (genvar queue = 0; queue < Queues; queue++) begin : gen_queue
    logic enqueue_hit;
    logic dequeue_hit;
    logic pending_hit;

    assign enqueue_hit = enqueue && enqueue_in_range && (enqueue_queue == QueueWidth'(queue));
    assign dequeue_hit = dequeue && (lookup_queue == QueueWidth'(queue));
    assign pending_hit = pending && (pending_queue == QueueWidth'(queue));

    always_ff @(posedge clk) begin
      if (rst) begin
        nonempty[queue] <= 1'b0;
        head[queue]     <= '0;
        second[queue]   <= '0;
        tail[queue]     <= '0;
      end else begin
        // a dequeue sees the queue before this cycle's enqueue
        if (dequeue_hit && dequeue_single) begin
          nonempty[queue] <= enqueue_hit;
          head[queue]     <= enqueue_cell;
        end else if (dequeue_hit) begin
          head[queue] <= lookup_second;
        end else if (enqueue_hit && !nonempty[queue]) begin
          nonempty[queue] <= 1'b1;
          head[queue]     <= enqueue_cell;
        end

        if (enqueue_hit && (dequeue_hit ? dequeue_double : enqueue_single)) begin
          second[queue] <= enqueue_cell;
        end else if (pending_hit && !dequeue_hit) begin
          second[queue] <= next_read_cell;
        end

        if (enqueue_hit) tail[queue] <= enqueue_cell;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending       <= 1'b0;
      pending_queue <= '0;
    end else begin
      pending       <= next_read;
      pending_queue <= lookup_queue;
    end
  end

  // next pointers, written at the old tail
  // A next pointer is read only after the enqueue behind its cell wrote it,
  // and never in the cycle of that write, so the array has no reset and no
  // bypass.
  akm_regfile #(
      .Depth(CellIds),
      .Width(CellWidth)
  ) u_next (
      .clk          (clk),
      .read_enable  (next_read),
      .read_address (lookup_second),
      .read_data    (next_read_cell),
      .write_enable (next_write),
      .write_address(enqueue_tail),
      .write_data   (enqueue_cell)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      queued_count <= '0;
    end else begin
      queued_count <= queued_count + QueuedWidth'(enqueue && enqueue_in_range)
          - QueuedWidth'(dequeue);
    end
  end

endmodule
