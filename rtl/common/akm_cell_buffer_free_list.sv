module akm_cell_buffer_free_list #(
    parameter  int Rows       = 256,
    localparam int RowWidth   = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int CountWidth = $clog2(Rows + 1)
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  pop,
    input  logic                  push,
    input  logic [  RowWidth-1:0] push_row,
    output logic [  RowWidth-1:0] head_row,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  localparam logic [RowWidth-1:0] LastIndex = RowWidth'(Rows - 1);

  logic                fresh_left;
  logic [RowWidth-1:0] fresh_row;
  logic [RowWidth-1:0] read_pointer;
  logic [RowWidth-1:0] read_pointer_next;
  logic [RowWidth-1:0] write_pointer;
  logic [RowWidth-1:0] stored_row;
  logic                bypass_valid;
  logic [RowWidth-1:0] bypass_row;
  logic                pop_taken;
  logic                push_taken;
  logic                fresh_taken;
  logic                fifo_taken;

  assign empty       = (count == '0);
  assign pop_taken   = pop && !empty;
  assign push_taken  = push && (count != CountWidth'(Rows));
  assign fresh_taken = pop_taken && fresh_left;
  assign fifo_taken  = pop_taken && !fresh_left;

  // Rows never allocated since reset come from a counter, and freed rows
  // queue behind it, so the row store needs no reset fill.
  assign head_row    = fresh_left ? fresh_row : bypass_valid ? bypass_row : stored_row;

  always_ff @(posedge clk) begin
    if (rst) begin
      fresh_left <= 1'b1;
      fresh_row  <= '0;
    end else if (fresh_taken) begin
      fresh_left <= (fresh_row != LastIndex);
      fresh_row  <= fresh_row + 1'b1;
    end
  end

  // freed rows, read one row ahead of the pop
  assign read_pointer_next = !fifo_taken ? read_pointer
      : (read_pointer == LastIndex) ? '0 : read_pointer + 1'b1;

  akm_regfile #(
      .Depth(Rows),
      .Width(RowWidth)
  ) u_rows (
      .clk          (clk),
      .read_enable  (fifo_taken),
      .read_address (read_pointer_next),
      .read_data    (stored_row),
      .write_enable (push_taken),
      .write_address(write_pointer),
      .write_data   (push_row)
  );

  // A row pushed to the place that is read in the same cycle, which happens
  // only when the queue is empty after this cycle's pop, is held in a
  // register until it is popped.
  always_ff @(posedge clk) begin
    if (rst) begin
      bypass_valid <= 1'b0;
      bypass_row   <= '0;
    end else if (push_taken && write_pointer == read_pointer_next) begin
      bypass_valid <= 1'b1;
      bypass_row   <= push_row;
    end else if (fifo_taken) begin
      bypass_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_pointer  <= '0;
      write_pointer <= '0;
      count         <= CountWidth'(Rows);
    end else begin
      read_pointer <= read_pointer_next;
      if (push_taken) write_pointer <= (write_pointer == LastIndex) ? '0 : write_pointer + 1'b1;
      count <= count + CountWidth'(push_taken) - CountWidth'(pop_taken);
    end
  end

endmodule
