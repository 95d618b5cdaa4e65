module akm_reset_stage (
    input  logic clk,
    input  logic rst_n,
    input  logic rst_sync,
    output logic rst
);

  // Asserted at once with rst_n and released one cycle after the
  // synchronizer. The flop loads 1 while its clear is released, so it cannot
  // go metastable on the release of rst_n.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst <= 1'b1;
    else rst <= rst_sync;
  end

endmodule
