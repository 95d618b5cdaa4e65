module akm_credit_return
  import akm_pkg::*;
#(
    parameter  int Modules     = 8,
    parameter  int Ports       = 8,
    parameter  int Links       = 8,
    localparam int SourceWidth = (Modules > 1) ? $clog2(Modules) : 1
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    akm_credit_event_if.consumer freed  [Ports],
    akm_credit_event_if.consumer lost   [Links],
    akm_credit_event_if.consumer arrived[Links],
    akm_ctrl_if.unit             control,
    akm_credit_if.om             credit [Ports]
);

  // a broadcast of slot t is answered in slot t + 5, which is S + 3
  localparam int SnapshotDelay = 5;

  // Take the snapshot in cycle 5 rather than cycle 0 of slot S + 3. The last
  // cells before the freeze travel in data slot S + 1, and with several claims
  // on link 7 their lost pulses run until cycle 4 of slot S + 3. A lost credit
  // added after the snapshot would be returned twice.
  localparam int SnapshotCycle = 5;

  typedef struct packed {
    logic                  hit;
    logic [EpochWidth-1:0] steps;
  } resync_window_t;

  logic [SlotCycleWidth-1:0] slot_cycle;
  logic [     SlotWidth-1:0] slot_number;
  logic                      slot_last;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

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

  // resync broadcasts covering each port
  logic [Ports-1:0] resync_hit;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      resync_hit[port] = 1'b0;
      if (control.ctrl.resync_update) begin
        case (control.ctrl.resync_scope)
          ResyncAll: resync_hit[port] = 1'b1;
          ResyncModule: resync_hit[port] = (int'(control.ctrl.resync_index) == int'(module_index));
          ResyncPort:
          resync_hit[port] = (int'(control.ctrl.resync_index) == int'(module_index) * Ports + port);
          default: resync_hit[port] = 1'b0;
        endcase
      end
    end
  end

  // broadcasts of one slot, delayed by whole slots until their snapshot
  resync_window_t [Ports-1:0]                                     resync_window;
  resync_window_t [Ports-1:0][SnapshotDelay-1:0]                  resync_delay;
  logic           [Ports-1:0]                                     snapshot;
  logic           [Ports-1:0][   EpochWidth-1:0]                  port_epoch;
  logic           [Ports-1:0][   EpochWidth-1:0]                  snapshot_epoch;
  logic           [Ports-1:0][      Modules-1:0][CreditWidth-1:0] reply_count;
  logic           [Ports-1:0]                                     reply_active;
  logic           [Ports-1:0]                                     reply_gap;
  logic           [Ports-1:0][  SourceWidth-1:0]                  reply_source;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      snapshot[port] = resync_delay[port][SnapshotDelay-1].hit
          && (slot_cycle == SlotCycleWidth'(SnapshotCycle));
      snapshot_epoch[port] = port_epoch[port] + resync_delay[port][SnapshotDelay-1].steps;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      resync_window <= '0;
      resync_delay  <= '0;
      port_epoch    <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (slot_last) begin
          resync_window[port] <= '0;
          resync_delay[port][0].hit <= resync_window[port].hit || resync_hit[port];
          resync_delay[port][0].steps <= resync_window[port].steps + EpochWidth'(resync_hit[port]);
          for (int stage = 1; stage < SnapshotDelay; stage++) begin
            resync_delay[port][stage] <= resync_delay[port][stage-1];
          end
        end else if (resync_hit[port]) begin
          resync_window[port].hit   <= 1'b1;
          resync_window[port].steps <= resync_window[port].steps + 1'b1;
        end
        if (snapshot[port]) begin
          port_epoch[port] <= snapshot_epoch[port];
        end
      end
    end
  end

  // one reply per IM from the snapshot cycle on
  always_ff @(posedge clk) begin
    if (rst) begin
      reply_active <= '0;
      reply_gap    <= '0;
      reply_source <= '0;
      reply_count  <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        // an IM applies its reply one cycle after it arrives, so the last IM could
        // otherwise lose a credit sent right behind its reply
        reply_gap[port] <= (snapshot[port] && (Modules == 1))
            || (reply_active[port] && (int'(reply_source[port]) == Modules - 1));
        if (snapshot[port]) begin
          reply_active[port] <= (Modules > 1);
          reply_source[port] <= SourceWidth'(1);
          reply_count[port]  <= pair_occupancy[port];
        end else if (reply_active[port]) begin
          reply_active[port] <= (int'(reply_source[port]) != Modules - 1);
          reply_source[port] <= reply_source[port] + 1'b1;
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
  logic        [Ports-1:0]                  send_credit;
  credit_msg_t [Ports-1:0]                  credit_message;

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

    // replies hold the bus until every IM has its own
    assign send_credit[port] = send_valid[port] && !snapshot[port] && !reply_active[port]
        && !reply_gap[port];

    credit_msg_t message;

    assign credit[port].message = credit_message[port];

    always_comb begin
      message = '0;
      if (snapshot[port]) begin
        message.valid  = 1'b1;
        message.reply  = 1'b1;
        message.source = '0;
        message.epoch  = snapshot_epoch[port];
        message.count  = pair_occupancy[port][0];
      end else if (reply_active[port]) begin
        message.valid  = 1'b1;
        message.reply  = 1'b1;
        message.source = ModuleWidth'(reply_source[port]);
        message.epoch  = port_epoch[port];
        message.count  = reply_count[port][reply_source[port]];
      end else if (send_credit[port]) begin
        message.valid  = 1'b1;
        message.source = ModuleWidth'(send_source[port]);
        message.epoch  = port_epoch[port];
        message.count  = pending_count[port][send_source[port]];
      end
      if (message.valid) message.parity = credit_parity(message);
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        credit_message[port] <= '0;
        send_pointer[port]   <= '0;
      end else begin
        credit_message[port] <= message;
        if (send_credit[port]) begin
          send_pointer[port] <= (int'(send_source[port]) == Modules - 1) ? '0
              : send_source[port] + 1'b1;
        end
      end
    end
  end

  // the snapshot covers every unsent credit of the port
  always_ff @(posedge clk) begin
    if (rst) begin
      pending_count  <= '0;
      pair_occupancy <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int source = 0; source < Modules; source++) begin
          if (snapshot[port] || (send_credit[port] && send_grant[port][source])) begin
            pending_count[port][source] <= returned[port][source];
          end else begin
            pending_count[port][source] <= pending_count[port][source] + returned[port][source];
          end
          pair_occupancy[port][source] <= pair_occupancy[port][source]
              + arrived_count[port][source] - CreditWidth'(freed_hit[port][source]);
        end
      end
    end
  end

  logic unused_control;
  assign unused_control = ^{slot_number, control.ctrl};

endmodule
