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

  logic [Queues-1:0] nonempty;
  logic [CellWidth-1:0] head[Queues];
  logic [CellWidth-1:0] tail[Queues];
  logic [CellWidth-1:0] lane_next[2];

  logic lookup_in_range;
  logic enqueue_in_range;
  logic [CellWidth-1:0] lookup_tail;
  logic [CellWidth-1:0] enqueue_tail;
  logic enqueue_nonempty;
  logic dequeue_single;
  logic [CellWidth-1:0] dequeue_next;

  if ((1 << QueueWidth) == Queues) begin : gen_full_range
    assign lookup_in_range  = 1'b1;
    assign enqueue_in_range = 1'b1;
  end else begin : gen_part_range
    assign lookup_in_range  = (lookup_queue < QueueWidth'(Queues));
    assign enqueue_in_range = (enqueue_queue < QueueWidth'(Queues));
  end

  // head lookup
  assign lookup_valid     = lookup_in_range && nonempty[lookup_queue];
  assign lookup_cell      = head[lookup_queue];
  assign lookup_tail      = tail[lookup_queue];
  assign dequeue_single   = (lookup_cell == lookup_tail);
  assign dequeue_next     = lane_next[lookup_cell[RowWidth]];

  assign enqueue_tail     = tail[enqueue_queue];
  assign enqueue_nonempty = nonempty[enqueue_queue];

  // per-queue head and tail
  for (genvar queue = 0; queue < Queues; queue++) begin : gen_queue
    logic enqueue_hit;
    logic dequeue_hit;

    assign enqueue_hit = enqueue && enqueue_in_range && (enqueue_queue == QueueWidth'(queue));
    assign dequeue_hit = dequeue && (lookup_queue == QueueWidth'(queue));

    always_ff @(posedge clk) begin
      if (rst) begin
        nonempty[queue] <= 1'b0;
        head[queue]     <= '0;
        tail[queue]     <= '0;
      end else begin
        // a dequeue sees the queue before this cycle's enqueue
        if (dequeue_hit && dequeue_single) begin
          nonempty[queue] <= enqueue_hit;
          head[queue]     <= enqueue_cell;
        end else if (dequeue_hit) begin
          head[queue] <= dequeue_next;
        end else if (enqueue_hit && !nonempty[queue]) begin
          nonempty[queue] <= 1'b1;
          head[queue]     <= enqueue_cell;
        end

        if (enqueue_hit) tail[queue] <= enqueue_cell;
      end
    end
  end

  // next pointers, written at the old tail
  // A next pointer is read only after the enqueue behind its cell wrote it,
  // so the array has no reset.
  for (genvar lane = 0; lane < 2; lane++) begin : gen_lane
    logic [CellWidth-1:0] next_cell[RowsPerLane];

    always_ff @(posedge clk) begin
      if (!rst && enqueue && enqueue_in_range && enqueue_nonempty
          && enqueue_tail[RowWidth] == lane[0]) begin
        next_cell[enqueue_tail[RowWidth-1:0]] <= enqueue_cell;
      end
    end

    assign lane_next[lane] = next_cell[lookup_cell[RowWidth-1:0]];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      queued_count <= '0;
    end else begin
      queued_count <= queued_count + QueuedWidth'(enqueue && enqueue_in_range)
          - QueuedWidth'(dequeue);
    end
  end

endmodule
