module akm_credit_return
  import akm_pkg::*;
#(
    parameter  int Modules     = 8,
    parameter  int Ports       = 8,
    parameter  int Links       = 8,
    parameter  int ModuleIndex = 0,
    localparam int SourceWidth = (Modules > 1) ? $clog2(Modules) : 1
) (
    input logic clk,
    input logic rst,

    akm_credit_event_if.consumer freed  [Ports],
    akm_credit_event_if.consumer lost   [Links],
    akm_credit_event_if.consumer arrived[Links],
    akm_credit_if.om             credit [Ports]
);

  if (ModuleIndex >= Modules) begin : g_index_check
    $error("module %0d is outside the fabric", ModuleIndex);
  end

  // flattened events
  logic [Ports-1:0]                  freed_valid;
  logic [Ports-1:0][ModuleWidth-1:0] freed_source;
  logic [Links-1:0]                  lost_valid;
  logic [Links-1:0][  PortWidth-1:0] lost_port;
  logic [Links-1:0][ModuleWidth-1:0] lost_source;
  logic [Links-1:0]                  arrived_valid;
  logic [Links-1:0][  PortWidth-1:0] arrived_port;
  logic [Links-1:0][ModuleWidth-1:0] arrived_source;

  for (genvar port = 0; port < Ports; port++) begin : g_freed
    assign freed_valid[port]  = freed[port].valid;
    assign freed_source[port] = freed[port].source_module;

    // the bus index is the port
    logic unused_port;
    assign unused_port = ^freed[port].port;
  end

  for (genvar link = 0; link < Links; link++) begin : g_link
    assign lost_valid[link]     = lost[link].valid;
    assign lost_port[link]      = lost[link].port;
    assign lost_source[link]    = lost[link].source_module;
    assign arrived_valid[link]  = arrived[link].valid;
    assign arrived_port[link]   = arrived[link].port;
    assign arrived_source[link] = arrived[link].source_module;
  end

  // pending credits and cells held, per port h and source IM i
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] pending_count;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] pair_occupancy;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] returned;
  logic [Ports-1:0][Modules-1:0]                  freed_hit;
  logic [Ports-1:0][Modules-1:0][CreditWidth-1:0] arrived_count;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int source = 0; source < Modules; source++) begin
        freed_hit[port][source] = freed_valid[port] && (int'(freed_source[port]) == source);
        returned[port][source] = CreditWidth'(freed_hit[port][source]);
        arrived_count[port][source] = '0;
        for (int link = 0; link < Links; link++) begin
          if (lost_valid[link] && (int'(lost_port[link]) == port)
              && (int'(lost_source[link]) == source)) begin
            returned[port][source] = returned[port][source] + 1'b1;
          end
          if (arrived_valid[link] && (int'(arrived_port[link]) == port)
              && (int'(arrived_source[link]) == source)) begin
            arrived_count[port][source] = arrived_count[port][source] + 1'b1;
          end
        end
      end
    end
  end

  // one message per port and cycle, round robin over the sources with credits
  logic        [Ports-1:0][    Modules-1:0] send_request;
  logic        [Ports-1:0]                  send_valid;
  logic        [Ports-1:0][    Modules-1:0] send_grant;
  logic        [Ports-1:0][SourceWidth-1:0] send_source;
  logic        [Ports-1:0][SourceWidth-1:0] send_pointer;
  logic        [Ports-1:0][ EpochWidth-1:0] port_epoch;
  credit_msg_t [Ports-1:0]                  credit_message;

  // resynchronization is not built, so every port stays in epoch 0
  assign port_epoch = '0;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    for (genvar source = 0; source < Modules; source++) begin : g_source
      assign send_request[port][source] = (pending_count[port][source] != '0);
    end

    akm_rr_arbiter #(
        .Width(Modules)
    ) u_arbiter (
        .request    (send_request[port]),
        .pointer    (send_pointer[port]),
        .grant_valid(send_valid[port]),
        .grant      (send_grant[port]),
        .grant_index(send_source[port])
    );

    credit_msg_t message;

    assign credit[port].message = credit_message[port];

    always_comb begin
      message        = '0;
      message.valid  = send_valid[port];
      message.reply  = 1'b0;
      message.source = ModuleWidth'(send_source[port]);
      message.epoch  = port_epoch[port];
      message.count  = pending_count[port][send_source[port]];
      message.parity = credit_parity(message);
      if (!send_valid[port]) message = '0;
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        credit_message[port] <= '0;
        send_pointer[port]   <= '0;
      end else begin
        credit_message[port] <= message;
        if (send_valid[port]) begin
          send_pointer[port] <= (int'(send_source[port]) == Modules - 1) ? '0
              : send_source[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_count  <= '0;
      pair_occupancy <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int source = 0; source < Modules; source++) begin
          pending_count[port][source] <= (send_grant[port][source] ? '0
              : pending_count[port][source]) + returned[port][source];
          pair_occupancy[port][source] <= pair_occupancy[port][source]
              + arrived_count[port][source] - CreditWidth'(freed_hit[port][source]);
        end
      end
    end
  end

endmodule
