module akm_event_merge_checker
  import akm_pkg::*;
#(
    parameter int Sources = 2
) (
    input logic clk,
    input logic rst,

    input logic [Sources-1:0] arrive,
    input logic [Sources-1:0] held,
    input logic [Sources-1:0] take,
    input logic               merged_valid,
    input logic               overflow
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst); a_take_one_hot :
  assert property ($onehot0(take));

  a_take_only_held :
  assert property ((take & ~held) == '0);

  a_output_follows_take :
  assert property (!$past(rst) |-> merged_valid == $past(|take));

  a_overflow_only_on_loss :
  assert property (!$past(rst) |-> overflow == $past(|(arrive & held & ~take)));

  // a held event leaves within one round of the arbiter
  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_held_event_leaves :
    assert property (held[source] |-> ##[0:Sources-1] take[source]);
  end

  c_overflow :
  cover property (overflow);

endmodule

bind akm_event_merge akm_event_merge_checker #(
    .Sources(Sources)
) u_event_merge_checker (
    .clk         (clk),
    .rst         (rst),
    .arrive      (arrive),
    .held        (held),
    .take        (take),
    .merged_valid(merged.valid),
    .overflow    (overflow)
);
