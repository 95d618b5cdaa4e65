module akm_event_merge_checker
  import akm_pkg::*;
#(
    parameter  int Sources   = 2,
    parameter  int Depth     = 1,
    localparam int FillWidth = $clog2(Depth + 1),
    localparam int WideWidth = 32
) (
    input logic clk,
    input logic rst,

    input logic    [     Sources-1:0]                   arrive,
    input logic    [     Sources-1:0][DroppedWidth-1:0] arrive_dropped,
    input charge_t [     Sources-1:0][  MaxModules-1:0] arrive_charge,
    input logic    [     Sources-1:0][   FillWidth-1:0] fill,
    input logic    [     Sources-1:0]                   held,
    input logic    [     Sources-1:0]                   take,
    input logic                                         merged_valid,
    input logic    [DroppedWidth-1:0]                   merged_dropped,
    input charge_t [  MaxModules-1:0]                   merged_charge
);

  default clocking @(posedge clk);
  endclocking

  // occupancy and losses modelled from the arrivals and takes alone
  logic [Sources-1:0][FillWidth-1:0] model_fill;
  logic [WideWidth-1:0] lost_wide;
  logic [WideWidth-1:0] dropped_wide;
  logic [MaxModules-1:0][WideWidth-1:0] link_wide;
  logic [MaxModules-1:0][WideWidth-1:0] message_wide;
  logic [MaxModules-1:0][WideWidth-1:0] link_sources;
  logic [MaxModules-1:0][1:0] link_kind_or;
  logic kind_without_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      model_fill <= '0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        model_fill[source] <= model_fill[source] - FillWidth'(take[source])
            + FillWidth'(arrive[source] && ((int'(model_fill[source]) < Depth) || take[source]));
      end
    end
  end

  always_comb begin
    lost_wide = '0;
    dropped_wide = '0;
    link_wide = '0;
    message_wide = '0;
    link_sources = '0;
    link_kind_or = '0;
    kind_without_count = 1'b0;
    for (int source = 0; source < Sources; source++) begin
      lost_wide = lost_wide + WideWidth'(arrive[source] && (int'(model_fill[source]) == Depth)
          && !take[source]);
      dropped_wide = dropped_wide + WideWidth'(arrive_dropped[source]);
      for (int cm = 0; cm < MaxModules; cm++) begin
        link_wide[cm] = link_wide[cm] + WideWidth'(arrive_charge[source][cm].link);
        message_wide[cm] = message_wide[cm] + WideWidth'(arrive_charge[source][cm].message);
        link_sources[cm] = link_sources[cm] + WideWidth'(arrive_charge[source][cm].link != '0);
        link_kind_or[cm] = link_kind_or[cm] | arrive_charge[source][cm].link_kind;
        if ((arrive_charge[source][cm].link == '0) && (arrive_charge[source][cm].link_kind != 0)) begin
          kind_without_count = 1'b1;
        end
      end
    end
  end

  default disable iff (rst); a_take_one_hot :
  assert property ($onehot0(take));

  a_take_only_held :
  assert property ((take & ~held) == '0);

  a_fill_matches_model :
  assert property (fill == model_fill);

  a_output_follows_take :
  assert property (!$past(rst) |-> merged_valid == $past(|take));

  // the lost count of a cycle is every event that found its queue full, plus the sources' own
  a_dropped_exact :
  assert property (!$past(rst) |-> WideWidth'(merged_dropped) == $past(lost_wide + dropped_wide));

  a_dropped_fits :
  assert property (lost_wide + dropped_wide < (WideWidth'(1) << DroppedWidth));

  // charges pass with one cycle of latency, summed without overflow
  for (genvar cm = 0; cm < MaxModules; cm++) begin : g_charge
    a_link_fits :
    assert property (link_wide[cm] < (WideWidth'(1) << ChargeWidth));
    a_message_fits :
    assert property (message_wide[cm] < (WideWidth'(1) << ChargeWidth));
    a_one_link_source :
    assert property (link_sources[cm] <= 1);
    a_link_passed :
    assert property (!$past(
        rst
    ) |-> WideWidth'(merged_charge[cm].link) == $past(
        link_wide[cm]
    ) && merged_charge[cm].link_kind == $past(
        link_kind_or[cm]
    ));
    a_message_passed :
    assert property (!$past(
        rst
    ) |-> WideWidth'(merged_charge[cm].message) == $past(
        message_wide[cm]
    ));
  end

  a_kind_only_with_count :
  assert property (!kind_without_count);

  // a held event leaves within one round of the arbiter
  for (genvar source = 0; source < Sources; source++) begin : g_source
    a_fill_bounded :
    assert property (int'(fill[source]) <= Depth);

    a_held_event_leaves :
    assert property (held[source] |-> ##[0:Sources-1] take[source]);
  end

  c_lost :
  cover property (lost_wide != 0);
  c_full_queue :
  cover property (Depth > 1 && fill[0] == FillWidth'(Depth));

endmodule

bind akm_event_merge akm_event_merge_checker #(
    .Sources(Sources),
    .Depth  (Depth)
) u_event_merge_checker (
    .clk           (clk),
    .rst           (rst),
    .arrive        (arrive),
    .arrive_dropped(arrive_dropped),
    .arrive_charge (arrive_charge),
    .fill          (fill),
    .held          (held),
    .take          (take),
    .merged_valid  (merged.valid),
    .merged_dropped(merged.dropped),
    .merged_charge (merged.charge)
);
