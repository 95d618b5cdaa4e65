module akm_credit_pair_formal
  import akm_pkg::*;
#(
    parameter  int Modules        = 2,
    parameter  int Links          = 2,
    parameter  int Scheme         = 0,
    parameter  bit Resync         = 1'b0,
    localparam int Ports          = 1,
    localparam int Queues         = Modules * Ports,
    localparam int BufferRowWidth = $clog2(ImCellCapacity / 2),
    localparam int SumWidth       = CreditWidth + 3
) (
    input logic                                       clk,
    input logic                                       rst,
    input logic   [       Ports-1:0]                  admit_valid,
    input logic   [       Ports-1:0][   VoqWidth-1:0] admit_voq,
    input logic   [BufferRowWidth:0]                  free_rows_min,
    input grant_t [       Links-1:0]                  grant_message,
    input ctrl_t                                      ctrl,
    input logic                                       req_valid,
    input logic                                       req_write,
    input logic   [IndAddrWidth-1:0]                  req_addr,
    input logic   [IndDataWidth-1:0]                  req_wdata,
    input logic                                       freed_valid,
    input logic   [ ModuleWidth-1:0]                  freed_source,
    input logic   [       Links-1:0]                  lost_valid,
    input logic   [       Links-1:0][ModuleWidth-1:0] lost_source,
    input logic   [       Links-1:0]                  arrived_valid,
    input logic   [       Links-1:0][ModuleWidth-1:0] arrived_source,
    input logic                                       other_send
);

  // the watched pair is IM 0 and egress port 0 of OM 0, which is VOQ 0 of IM 0
  localparam int Voq = 0;
  localparam int Source = 0;
  localparam int Other = 1;

  akm_admit_if #(.Queues(Queues)) admit[Ports] ();
  akm_buf_status_if #(.RowWidth(BufferRowWidth)) buffer_status ();
  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match ();
  akm_sched_if sched[Links] ();
  akm_buf_rd_if #(
      .QueueWidth(VoqWidth),
      .TagWidth  (1)
  ) dispatch[Links] ();
  akm_notice_if #(.Links(Links)) notices[Modules] ();
  akm_credit_if credits[Modules*Ports] ();
  akm_credit_if om_bus[Ports] ();
  akm_ctrl_if control ();
  akm_event_if events ();
  akm_reg_if manager_regs ();
  akm_reg_if matcher_regs ();
  akm_credit_event_if freed[Ports] ();
  akm_credit_event_if lost[Links] ();
  akm_credit_event_if arrived[Links] ();

  logic [Queues-1:0] blocked;

  for (genvar port = 0; port < Ports; port++) begin : g_admit
    assign admit[port].valid = admit_valid[port];
    assign admit[port].voq   = admit_voq[port];
  end

  assign blocked = admit[0].blocked;

  for (genvar link = 0; link < Links; link++) begin : g_link
    assign sched[link].grant           = grant_message[link];
    assign dispatch[link].grant        = dispatch[link].request;

    assign lost[link].valid            = lost_valid[link];
    assign lost[link].port             = '0;
    assign lost[link].source_module    = lost_source[link];
    assign arrived[link].valid         = arrived_valid[link];
    assign arrived[link].port          = '0;
    assign arrived[link].source_module = arrived_source[link];
  end

  assign freed[0].valid         = freed_valid;
  assign freed[0].port          = '0;
  assign freed[0].source_module = freed_source;

  // the credit bus of OM 0 reaches the IM, and the other OM sends nothing
  credit_msg_t bus_message;

  assign bus_message        = om_bus[0].message;
  assign credits[0].message = bus_message;

  for (genvar j = 1; j < Modules; j++) begin : g_idle_bus
    assign credits[j].message = '0;
  end

  // the same broadcast reaches both ends
  ctrl_t ctrl_used;

  always_comb begin
    ctrl_used = ctrl;
    if (!Resync) ctrl_used.resync_update = 1'b0;
  end

  assign buffer_status.free_rows_min = free_rows_min;
  assign control.ctrl                = ctrl_used;
  assign manager_regs.req_valid      = req_valid;
  assign manager_regs.req_write      = req_write;
  assign manager_regs.req_addr       = req_addr;
  assign manager_regs.req_wdata      = req_wdata;
  assign matcher_regs.req_valid      = req_valid;
  assign matcher_regs.req_write      = req_write;
  assign matcher_regs.req_addr       = req_addr;
  assign matcher_regs.req_wdata      = req_wdata;

  akm_voq_manager #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) im (
      .clk          (clk),
      .rst          (rst),
      .module_index (ModuleWidth'(Source)),
      .location     ('0),
      .admit        (admit),
      .buffer_status(buffer_status),
      .match        (match),
      .sched        (sched),
      .dispatch     (dispatch),
      .notices      (notices),
      .credits      (credits),
      .control      (control),
      .events       (events),
      .regs         (manager_regs)
  );

  akm_dispatch_matcher #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) matcher (
      .clk         (clk),
      .rst         (rst),
      .module_index(ModuleWidth'(Source)),
      .match       (match),
      .control     (control),
      .regs        (matcher_regs)
  );

  akm_credit_return #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links)
  ) om (
      .clk         (clk),
      .rst         (rst),
      .module_index('0),
      .freed       (freed),
      .lost        (lost),
      .arrived     (arrived),
      .control     (control),
      .credit      (om_bus)
  );

  // start from reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // link model: cells read from the watched VOQ, and the other IM's pair
  logic [CreditWidth-1:0] on_link;
  logic [CreditWidth-1:0] on_link_old;
  logic [CreditWidth-1:0] other_held;
  logic [CreditWidth-1:0] other_on_link;
  logic [CreditWidth-1:0] link_done     [Modules];
  logic [CreditWidth-1:0] other_receive;
  logic                   read_now;

  assign read_now = im.dispatch_now[Voq];

  always_comb begin
    for (int source = 0; source < Modules; source++) begin
      link_done[source] = '0;
      for (int link = 0; link < Links; link++) begin
        if (arrived_valid[link] && int'(arrived_source[link]) == source) link_done[source] += 1'b1;
        if (lost_valid[link] && int'(lost_source[link]) == source) link_done[source] += 1'b1;
      end
    end
    other_receive = (bus_message.valid && !bus_message.reply
                     && int'(bus_message.source) == Other) ? bus_message.count : '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      on_link       <= '0;
      on_link_old   <= '0;
      other_held    <= CreditWidth'(OmCellsPerPair);
      other_on_link <= '0;
    end else begin
      on_link <= on_link + CreditWidth'(read_now) - link_done[Source];
      if (im.slot_last) on_link_old <= on_link - link_done[Source];
      else if (link_done[Source] > on_link_old) on_link_old <= '0;
      else on_link_old <= on_link_old - link_done[Source];
      other_held    <= other_held - CreditWidth'(other_send) + other_receive;
      other_on_link <= other_on_link + CreditWidth'(other_send) - link_done[Other];
    end
  end

  // Ingress admits only into a VOQ that is not blocked. A link reports a cell
  // of a pair only while one is on its way, the other IM sends only with a
  // credit, and the egress port frees only a cell that the OM holds.
  always_comb begin
    if (!reset_seen) assume (rst);
    for (int port = 0; port < Ports; port++) begin
      if (admit_valid[port]) begin
        assume (int'(admit_voq[port]) < Queues);
        assume (!blocked[admit_voq[port][$clog2(Queues)-1:0]]);
      end
    end
    for (int link = 0; link < Links; link++) begin
      if (arrived_valid[link]) assume (int'(arrived_source[link]) < Modules);
      if (lost_valid[link]) assume (int'(lost_source[link]) < Modules);
    end
    assume (link_done[Source] <= on_link);

    // With resynchronization a cell read in one data slot lands or is found
    // lost by the end of the next, which the snapshot in slot S+3 relies on.
    if (Resync && im.slot_last) assume (link_done[Source] >= on_link_old);
    assume (link_done[Other] <= other_on_link);
    if (other_send) assume (other_held != '0);
    if (freed_valid) begin
      assume (int'(freed_source) < Modules);
      assume (om.pair_occupancy[0][freed_source[0]] != '0);
    end
  end

  // credit invariant of the watched pair
  logic [SumWidth-1:0] held;
  logic [SumWidth-1:0] in_flight;
  logic [SumWidth-1:0] in_om;
  logic [SumWidth-1:0] on_bus;
  logic [SumWidth-1:0] at_input;
  logic [SumWidth-1:0] pair_total;

  assign held = SumWidth'(im.credit_count[Voq]);
  assign on_bus = (bus_message.valid && !bus_message.reply && int'(bus_message.source) == Source)
      ? SumWidth'(bus_message.count) : '0;
  assign at_input = (im.credit_message[Voq].valid && !im.credit_message[Voq].reply
                     && int'(im.credit_message[Voq].source) == Source)
      ? SumWidth'(im.credit_message[Voq].count) : '0;
  assign in_flight = SumWidth'(im.inflight_count[Voq]) + SumWidth'(on_link)
      + SumWidth'(om.pending_count[0][Source]) + on_bus + at_input
      + SumWidth'(im.arrival_count[Voq]);
  assign in_om = SumWidth'(om.pair_occupancy[0][Source]);
  assign pair_total = held + in_flight + in_om;

  // A resynchronization of the port runs from a broadcast that covers it until
  // the IM applies a reply of its current epoch with no newer freeze behind it.
  logic broadcast;
  logic resync_active;
  logic frozen;

  assign broadcast = ctrl_used.resync_update && (ctrl.resync_scope == ResyncAll
      || (ctrl.resync_scope == ResyncModule && ctrl.resync_index == '0)
      || (ctrl.resync_scope == ResyncPort && ctrl.resync_index == '0));
  assign frozen = im.u_resync.voq_frozen[Voq];

  // whether a resynchronization has ended
  logic resumed;

  always_ff @(posedge clk) begin
    if (rst) begin
      resumed <= 1'b0;
    end else begin
      if (resync_active && !broadcast && im.u_resync.reply_apply[Voq]
          && !im.u_resync.freeze_staged[Voq] && !im.u_resync.freeze_next[Voq]) begin
        resumed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      resync_active <= 1'b0;
    end else if (broadcast) begin
      resync_active <= 1'b1;
    end else if (im.u_resync.reply_apply[Voq] && !im.u_resync.freeze_staged[Voq]
                 && !im.u_resync.freeze_next[Voq]) begin
      resync_active <= 1'b0;
    end
  end

  always_comb begin
    if (reset_seen && !rst) begin
      if (!resync_active && !frozen) assert (pair_total == SumWidth'(OmCellsPerPair));
    end
  end

  // The fault manager broadcasts nothing that covers a port in the slot of a covering
  // broadcast or in the ResyncSpacing - 1 slots after it.
  localparam int ResyncSpacing = 7;
  localparam int SpacingWidth = $clog2(ResyncSpacing + 1);

  logic                    broadcast_seen;
  logic [SpacingWidth-1:0] broadcast_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      broadcast_seen <= 1'b0;
      broadcast_age  <= '0;
    end else if (broadcast) begin
      broadcast_seen <= 1'b1;
      broadcast_age  <= im.slot_last ? SpacingWidth'(1) : '0;
    end else if (im.slot_last && broadcast_age != SpacingWidth'(ResyncSpacing)) begin
      broadcast_age <= broadcast_age + 1'b1;
    end
  end

  always_comb begin
    if (broadcast && broadcast_seen) assume (broadcast_age == SpacingWidth'(ResyncSpacing));
  end

  // Helper invariants for the induction. The three slot timers agree, the
  // resynchronization state stays idle, and the in-flight count of every VOQ
  // equals its phase-2 request plus a granted cell that waits for its read.
  logic [Queues-1:0][1:0] request_count;

  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      request_count[v] = '0;
      for (int link = 0; link < Links; link++) begin
        if (im.u_phase2.request_valid[link] && int'(im.u_phase2.request_voq[link]) == v) begin
          request_count[v] += 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (reset_seen && !rst) begin
      assert (matcher.u_slot_timer.slot_cycle == im.u_slot_timer.slot_cycle);
      assert (matcher.u_slot_timer.slot_number == im.u_slot_timer.slot_number);
      assert (om.u_slot_timer.slot_cycle == im.u_slot_timer.slot_cycle);
      if (!Resync) begin
        assert (!resync_active);
        assert (im.u_resync.voq_frozen == '0);
        assert (im.u_resync.freeze_staged == '0);
        assert (im.u_resync.freeze_next == '0);
        assert (im.u_resync.steps_staged == '0);
        assert (im.u_resync.steps_next == '0);
        assert (im.u_resync.reply_apply == '0);
        assert (im.u_resync.epoch[Voq] == om.port_epoch[0]);
        assert (om.resync_window == '0);
        assert (om.resync_delay == '0);
        assert (om.reply_active == '0);
        assert (om.reply_gap == '0);
      end
      for (int v = 0; v < Queues; v++) begin
        assert (request_count[v] <= 2'd1);
        assert (im.inflight_count[v] == request_count[v]
                + 2'(im.slot_cycle == '0 && im.u_phase2.voq_dispatched[v]));
      end
    end
  end

  // reachability: credits are in every place at once, a message returns more
  // than one, and a reserved credit comes back from a lost phase 2
  always_comb begin
    if (reset_seen && !rst) begin
      cover (in_om != '0 && on_link != '0 && im.inflight_count[Voq] != '0);
      cover (on_bus > SumWidth'(1));
      cover (im.lost_now[Voq]);
      if (Resync) cover (resumed && !frozen);
      if (Scheme == int'(SchemeCrrdOg)) cover (im.open_now[Voq]);
    end
  end

endmodule
