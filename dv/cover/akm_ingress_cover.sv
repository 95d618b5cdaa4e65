module akm_ingress_cover (
    input logic clk,
    input logic rst,

    input logic s_axis_tvalid,
    input logic s_axis_tready
);

  covergroup cg_ingress with function sample (logic ready);
    option.per_instance = 0;

    offered_beat: coverpoint ready {bins taken = {1'b1}; bins refused = {1'b0};}
  endgroup

  cg_ingress ingress_cover = new();

  // the group takes its values as arguments, because the coverage build binds the signals
  // that a clocked group reads to the first instance of each module specialization
  always @(posedge clk) begin
    if (!rst && s_axis_tvalid) ingress_cover.sample(s_axis_tready);
  end

endmodule
