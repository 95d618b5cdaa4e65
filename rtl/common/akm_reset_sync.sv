module akm_reset_sync #(
    parameter int Stages = 3
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst
);

  // asynchronous assertion, synchronous release
  logic [Stages-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain <= '0;
    else chain <= {chain[Stages-2:0], 1'b1};
  end

  assign rst = ~chain[Stages-1];

endmodule
