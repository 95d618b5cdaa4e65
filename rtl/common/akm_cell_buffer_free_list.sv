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

  logic [RowWidth-1:0] rows          [Rows];
  logic [RowWidth-1:0] read_pointer;
  logic [RowWidth-1:0] write_pointer;
  logic                pop_taken;
  logic                push_taken;

  assign empty      = (count == '0);
  assign head_row   = rows[read_pointer];
  assign pop_taken  = pop && !empty;
  assign push_taken = push && (count != CountWidth'(Rows));

  // every row is free after reset, in ascending order
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int index = 0; index < Rows; index++) rows[index] <= RowWidth'(index);
    end else if (push_taken) begin
      rows[write_pointer] <= push_row;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_pointer  <= '0;
      write_pointer <= '0;
      count         <= CountWidth'(Rows);
    end else begin
      if (pop_taken) read_pointer <= (read_pointer == LastIndex) ? '0 : read_pointer + 1'b1;
      if (push_taken) write_pointer <= (write_pointer == LastIndex) ? '0 : write_pointer + 1'b1;
      count <= count + CountWidth'(push_taken) - CountWidth'(pop_taken);
    end
  end

endmodule
