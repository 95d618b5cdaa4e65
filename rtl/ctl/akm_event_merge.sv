module akm_event_merge
  import akm_pkg::*;
#(
    parameter  int Sources     = 2,
    localparam int SourceWidth = (Sources > 1) ? $clog2(Sources) : 1
) (
    input logic clk,
    input logic rst,

           akm_event_if.sink   sources [Sources],
           akm_event_if.source merged,
    output logic               overflow
);

  logic   [    Sources-1:0] arrive;
  event_t [    Sources-1:0] arrive_info;
  logic   [    Sources-1:0] held;
  event_t [    Sources-1:0] held_info;
  event_t                   take_info;
  logic   [    Sources-1:0] take;
  logic                     take_valid;
  logic   [SourceWidth-1:0] take_index;
  logic   [SourceWidth-1:0] pointer;
  logic   [    Sources-1:0] lost;

  for (genvar source = 0; source < Sources; source++) begin : g_source
    assign arrive[source]      = sources[source].valid;
    assign arrive_info[source] = sources[source].event_info;
  end

  akm_rr_arbiter #(
      .Width(Sources)
  ) u_arbiter (
      .request    (held),
      .pointer    (pointer),
      .grant_valid(take_valid),
      .grant      (take),
      .grant_index(take_index)
  );

  // a full holding register that is not emptied this cycle drops the arrival
  assign lost = arrive & held & ~take;

  always_ff @(posedge clk) begin
    if (rst) begin
      held         <= '0;
      pointer      <= '0;
      merged.valid <= 1'b0;
      overflow     <= 1'b0;
    end else begin
      held         <= (held & ~take) | arrive;
      merged.valid <= take_valid;
      overflow     <= |lost;
      if (take_valid) begin
        pointer <= (int'(take_index) == Sources - 1) ? '0 : take_index + 1'b1;
      end
    end
  end

  // the grant is one-hot, so an or of the taken entries selects one
  always_comb begin
    take_info = '0;
    for (int source = 0; source < Sources; source++) begin
      if (take[source]) begin
        take_info = take_info | held_info[source];
      end
    end
  end

  // event payload
  always_ff @(posedge clk) begin
    for (int source = 0; source < Sources; source++) begin
      if (arrive[source] && (!held[source] || take[source])) begin
        held_info[source] <= arrive_info[source];
      end
    end
    merged.event_info <= take_info;
  end

endmodule
