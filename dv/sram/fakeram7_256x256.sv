module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int Depth = 256;
  localparam int Width = 256;

  logic [Width-1:0] memory[Depth];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
  end

  // flips one stored bit now, it stays until the row is written again
  task automatic flip_bit(input int row, input int column);
    if (row < 0 || row >= Depth || column < 0 || column >= Width) begin
      $error("%m: flip_bit(%0d, %0d) outside the macro", row, column);
    end else begin
      memory[row][column] = ~memory[row][column];
    end
  endtask

endmodule
