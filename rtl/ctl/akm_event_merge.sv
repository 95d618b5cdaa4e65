module akm_event_merge
  import akm_pkg::*;
#(
    parameter  int Sources     = 2,
    parameter  int Depth       = 1,
    localparam int SourceWidth = (Sources > 1) ? $clog2(Sources) : 1,
    localparam int PlaceWidth  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int FillWidth   = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst,

    akm_event_if.sink   sources[Sources],
    akm_event_if.source merged
);

  if ((Depth < 1) || ((Depth & (Depth - 1)) != 0)) begin : g_depth_check
    $error("event merge depth %0d is not a power of two", Depth);
  end

  localparam int LostWidth = $clog2(Sources + 1);

  logic    [    Sources-1:0]                              arrive;
  event_t  [    Sources-1:0]                              arrive_info;
  logic    [    Sources-1:0][           DroppedWidth-1:0] arrive_dropped;
  charge_t [    Sources-1:0][             MaxModules-1:0] arrive_charge;
  logic    [    Sources-1:0][MaxModules * MaxPorts - 1:0] sources_resync_ports;
  logic    [    Sources-1:0]                              sources_resync_module;
  logic    [    Sources-1:0][              FillWidth-1:0] fill;
  logic    [    Sources-1:0][             PlaceWidth-1:0] first;
  event_t  [    Sources-1:0][                  Depth-1:0] held_info;
  event_t  [    Sources-1:0]                              head_info;
  logic    [    Sources-1:0]                              held;
  logic    [    Sources-1:0]                              full;
  logic    [    Sources-1:0]                              accept;
  logic    [    Sources-1:0]                              lost;
  event_t                                                 take_info;
  logic    [    Sources-1:0]                              take;
  logic                                                   take_valid;
  logic    [SourceWidth-1:0]                              take_index;
  logic    [SourceWidth-1:0]                              pointer;

  for (genvar source = 0; source < Sources; source++) begin : g_source
    assign arrive[source]                = sources[source].valid;
    assign arrive_info[source]           = sources[source].event_info;
    assign arrive_dropped[source]        = sources[source].dropped;
    assign arrive_charge[source]         = sources[source].charge;
    assign sources_resync_ports[source]  = sources[source].resync_ports;
    assign sources_resync_module[source] = sources[source].resync_module;
    assign held[source]                  = (fill[source] != '0);
    assign full[source]                  = (int'(fill[source]) == Depth);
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

  // a full queue that is not emptied this cycle drops the arrival
  assign accept = arrive & (~full | take);
  assign lost   = arrive & full & ~take;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill         <= '0;
      first        <= '0;
      pointer      <= '0;
      merged.valid <= 1'b0;
    end else begin
      for (int source = 0; source < Sources; source++) begin
        fill[source] <= fill[source] - FillWidth'(take[source]) + FillWidth'(accept[source]);
        if (take[source] && (Depth > 1)) first[source] <= first[source] + 1'b1;
      end
      merged.valid <= take_valid;
      if (take_valid) begin
        pointer <= (int'(take_index) == Sources - 1) ? '0 : take_index + 1'b1;
      end
    end
  end

  // an arrival goes behind the held events, into the place a take frees when full
  for (genvar source = 0; source < Sources; source++) begin : g_place
    if (Depth == 1) begin : g_single
      logic unused_first;

      always_ff @(posedge clk) begin
        if (accept[source]) held_info[source][0] <= arrive_info[source];
      end

      assign head_info[source] = held_info[source][0];
      assign unused_first = first[source];
    end else begin : g_queue
      always_ff @(posedge clk) begin
        if (accept[source]) begin
          held_info[source][PlaceWidth'(first[source]+fill[source])] <= arrive_info[source];
        end
      end

      assign head_info[source] = held_info[source][first[source]];
    end
  end

  // the grant is one-hot, so an or of the taken heads selects one
  always_comb begin
    take_info = '0;
    for (int source = 0; source < Sources; source++) begin
      if (take[source]) begin
        take_info = take_info | head_info[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    merged.event_info <= take_info;
  end

  // losses, charges and resync requests of all sources, passed on with a fixed latency of one cycle
  logic    [           DroppedWidth-1:0] dropped_sum;
  charge_t [             MaxModules-1:0] charge_sum;
  logic    [              LostWidth-1:0] lost_count;
  logic    [MaxModules * MaxPorts - 1:0] resync_ports_any;
  logic                                  resync_module_any;

  always_comb begin
    lost_count = '0;
    for (int source = 0; source < Sources; source++) begin
      lost_count = lost_count + LostWidth'(lost[source]);
    end
    dropped_sum       = DroppedWidth'(lost_count);
    charge_sum        = '0;
    resync_ports_any  = '0;
    resync_module_any = 1'b0;
    for (int source = 0; source < Sources; source++) begin
      dropped_sum       = dropped_sum + arrive_dropped[source];
      resync_ports_any  = resync_ports_any | sources_resync_ports[source];
      resync_module_any = resync_module_any | sources_resync_module[source];
      for (int cm = 0; cm < MaxModules; cm++) begin
        charge_sum[cm].link_kind = link_error_e'(charge_sum[cm].link_kind
            | arrive_charge[source][cm].link_kind);
        charge_sum[cm].link = charge_sum[cm].link + arrive_charge[source][cm].link;
        charge_sum[cm].message = charge_sum[cm].message + arrive_charge[source][cm].message;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      merged.dropped       <= '0;
      merged.charge        <= '0;
      merged.resync_ports  <= '0;
      merged.resync_module <= 1'b0;
    end else begin
      merged.dropped       <= dropped_sum;
      merged.charge        <= charge_sum;
      merged.resync_ports  <= resync_ports_any;
      merged.resync_module <= resync_module_any;
    end
  end

endmodule
