module akm_ingress_cover (
    input logic clk,
    input logic rst,

    input logic s_axis_tvalid,
    input logic s_axis_tready
);

  covergroup cg_ingress @(posedge clk);
    option.per_instance = 0;

    offered_beat: coverpoint s_axis_tready iff (!rst && s_axis_tvalid) {
      bins taken = {1'b1}; bins refused = {1'b0};
    }
  endgroup

  cg_ingress ingress_cover = new();

endmodule
