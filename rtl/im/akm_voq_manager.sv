module akm_voq_manager
  import akm_pkg::*;
#(
    parameter  int Modules = 8,
    parameter  int Ports   = 8,
    parameter  int Links   = 8,
    parameter  int Scheme  = 0,
    localparam int Queues  = Modules * Ports
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    // location of the grant errors of link 0
    input logic [EventLocationWidth-1:0] location,

    akm_admit_if.manager      admit        [        Ports],
    akm_buf_status_if.monitor buffer_status,
    akm_match_if.manager      match,
    akm_sched_if.im           sched        [        Links],
    akm_buf_rd_if.requester   dispatch     [        Links],
    akm_notice_if.im          notices      [      Modules],
    akm_credit_if.im          credits      [Modules*Ports],
    akm_ctrl_if.unit          control,
    akm_event_if.source       events,
    akm_reg_if.slave          regs
);

  localparam int OccupancyWidth = $clog2(ImCellCapacity + 1);
  localparam int InflightWidth = 2;
  localparam int AdmitWidth = $clog2(Ports + 1);
  localparam int CellBaseWidth = OccupancyWidth + 1;
  localparam int CreditBaseWidth = CreditWidth + 1;
  localparam int KindWidth = 2;
  localparam logic [KindWidth-1:0] KindOccupancy = KindWidth'(0);
  localparam logic [KindWidth-1:0] KindCredits = KindWidth'(1);
  localparam logic [KindWidth-1:0] KindInflight = KindWidth'(2);
  localparam logic [SlotCycleWidth-1:0] DispatchCycle = SlotCycleWidth'(0);

  logic [SlotCycleWidth-1:0] slot_cycle;
  logic [     SlotWidth-1:0] slot_number;
  logic                      slot_last;
  logic                      slot_first;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  assign slot_first = (slot_cycle == SlotCycleWidth'(0));

  // per-VOQ state
  logic        [ Queues-1:0][OccupancyWidth-1:0]                occupancy_count;
  logic        [ Queues-1:0][ InflightWidth-1:0]                inflight_count;
  logic        [ Queues-1:0][   CreditWidth-1:0]                credit_count;
  logic        [ Queues-1:0][   CreditWidth-1:0]                arrival_count;
  logic        [ Queues-1:0]                                    eligible;

  // flat views of the interface arrays
  logic        [  Ports-1:0]                                    admit_valid;
  logic        [  Ports-1:0][      VoqWidth-1:0]                admit_voq;
  logic        [ Queues-1:0]                                    blocked;
  request_t    [  Links-1:0]                                    request_message;
  grant_t      [  Links-1:0]                                    grant_message;
  accept_t     [  Links-1:0]                                    accept_message;
  logic        [  Links-1:0]                                    dispatch_request;
  logic        [  Links-1:0][      VoqWidth-1:0]                dispatch_queue;
  logic        [Modules-1:0][         Links-1:0]                notice_valid;
  logic        [Modules-1:0][         Links-1:0][PortWidth-1:0] notice_port;
  logic        [Modules-1:0]                                    notice_parity;
  credit_msg_t [ Queues-1:0]                                    credit_message;

  for (genvar h = 0; h < Ports; h++) begin : g_admit
    assign admit_valid[h]   = admit[h].valid;
    assign admit_voq[h]     = admit[h].voq;
    assign admit[h].blocked = blocked;
  end

  logic [Links-1:0] unused_read_grant;

  for (genvar r = 0; r < Links; r++) begin : g_link
    assign sched[r].request = request_message[r];
    assign sched[r].accept = accept_message[r];
    assign grant_message[r] = sched[r].grant;
    assign dispatch[r].request = dispatch_request[r];
    assign dispatch[r].queue = dispatch_queue[r];
    assign unused_read_grant[r] = dispatch[r].grant;
  end

  for (genvar j = 0; j < Modules; j++) begin : g_notice
    assign notices[j].valid  = notice_valid[j];
    assign notices[j].port   = notice_port[j];
    assign notices[j].parity = notice_parity[j];
  end

  // credit bus of egress port j*Ports+h feeds VOQ h*Modules+j
  credit_msg_t [Queues-1:0] credit_input;

  for (genvar j = 0; j < Modules; j++) begin : g_credit_module
    for (genvar h = 0; h < Ports; h++) begin : g_credit_port
      assign credit_input[h*Modules+j] = credits[j*Ports+h].message;
    end
  end

  // The credit buses run from every OM across the die, so they are registered
  // here before any logic.
  always_ff @(posedge clk) begin
    if (rst) begin
      credit_message <= '0;
    end else begin
      credit_message <= credit_input;
    end
  end

  // admission check
  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      blocked[v] = (occupancy_count[v] >= OccupancyWidth'(control.ctrl.voq_limit)) |
          (occupancy_count[v] >= OccupancyWidth'(buffer_status.free_rows_min));
    end
  end

  // admissions per VOQ
  logic [Queues-1:0][AdmitWidth-1:0] admit_count;

  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      admit_count[v] = '0;
      for (int h = 0; h < Ports; h++) begin
        if (admit_valid[h] && admit_voq[h] == VoqWidth'(v)) begin
          admit_count[v] = admit_count[v] + AdmitWidth'(1);
        end
      end
    end
  end

  // resync freeze, epochs and replies
  logic [Queues-1:0]                  voq_frozen;
  logic [Queues-1:0]                  freeze_next;
  logic [Queues-1:0]                  credit_take;
  logic [Queues-1:0]                  reply_apply;
  logic [Queues-1:0][CreditWidth-1:0] reply_credits;
  logic [Queues-1:0]                  timeout_expired;

  akm_voq_resync #(
      .Modules(Modules),
      .Ports  (Ports)
  ) u_resync (
      .clk            (clk),
      .rst            (rst),
      .module_index   (module_index),
      .slot_first     (slot_first),
      .slot_last      (slot_last),
      .resync_update  (control.ctrl.resync_update),
      .resync_scope   (control.ctrl.resync_scope),
      .resync_index   (control.ctrl.resync_index),
      .resync_timeout (control.ctrl.resync_timeout),
      .credit_message (credit_message),
      .voq_frozen     (voq_frozen),
      .freeze_next    (freeze_next),
      .credit_take    (credit_take),
      .reply_apply    (reply_apply),
      .reply_credits  (reply_credits),
      .timeout_expired(timeout_expired)
  );

  // phase 2
  logic [Queues-1:0] cells_one;
  logic [Queues-1:0] cells_two;
  logic [Queues-1:0] credits_one;
  logic [Queues-1:0] credits_two;
  logic [Queues-1:0] voq_lost;
  logic [Queues-1:0] voq_regular;
  logic [Queues-1:0] voq_open;
  logic [Queues-1:0] voq_drop;
  logic [Queues-1:0] voq_dispatched;
  logic [Links-1:0] grant_error;
  logic [Links-1:0][EventDetailWidth-1:0] grant_error_detail;

  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      cells_one[v] = (occupancy_count[v] > OccupancyWidth'(inflight_count[v]));
      cells_two[v] = (occupancy_count[v] > OccupancyWidth'(inflight_count[v]) + OccupancyWidth'(1));
      credits_one[v] = (credit_count[v] != '0);
      credits_two[v] = (credit_count[v] > CreditWidth'(1));
    end
  end

  akm_voq_phase2 #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_phase2 (
      .clk               (clk),
      .rst               (rst),
      .slot_cycle        (slot_cycle),
      .match_valid       (match.match_valid),
      .match_voq         (match.match_voq),
      .grant_ok          (match.grant_ok),
      .grant_voq         (match.grant_voq),
      .cells_one         (cells_one),
      .cells_two         (cells_two),
      .credits_one       (credits_one),
      .credits_two       (credits_two),
      .voq_frozen        (voq_frozen),
      .request_message   (request_message),
      .grant_message     (grant_message),
      .accept_message    (accept_message),
      .dispatch_request  (dispatch_request),
      .dispatch_queue    (dispatch_queue),
      .notice_valid      (notice_valid),
      .notice_port       (notice_port),
      .notice_parity     (notice_parity),
      .voq_lost          (voq_lost),
      .voq_regular       (voq_regular),
      .voq_open          (voq_open),
      .voq_drop          (voq_drop),
      .voq_dispatched    (voq_dispatched),
      .grant_error       (grant_error),
      .grant_error_detail(grant_error_detail)
  );

  // mask changes take effect at the second slot boundary after their update
  logic             mask_staged_valid;
  logic [Links-1:0] mask_staged;
  logic             mask_next_valid;
  logic [Links-1:0] mask_next;
  logic [Links-1:0] link_enable;

  always_ff @(posedge clk) begin
    if (rst) begin
      mask_staged_valid <= 1'b0;
      mask_staged       <= '0;
      mask_next_valid   <= 1'b0;
      mask_next         <= '0;
      link_enable       <= '1;
    end else if (slot_last) begin
      mask_staged_valid <= 1'b0;
      mask_next_valid <= mask_staged_valid | control.ctrl.mask_update;
      mask_next <= control.ctrl.mask_update ? control.ctrl.mask_value[Links-1:0] : mask_staged;
      if (mask_next_valid) link_enable <= ~mask_next;
    end else if (control.ctrl.mask_update) begin
      mask_staged_valid <= 1'b1;
      mask_staged       <= control.ctrl.mask_value[Links-1:0];
    end
  end

  assign match.link_enable = link_enable;
  assign match.iterations_minus_one = control.ctrl.iterations_minus_one;
  assign match.eligible = eligible;

  // counter changes of this edge
  logic [Queues-1:0] lost_now;
  logic [Queues-1:0] open_now;
  logic [Queues-1:0] reserve_now;
  logic [Queues-1:0] dispatch_now;

  assign lost_now     = slot_last ? voq_lost : '0;
  assign open_now     = slot_last ? voq_open : '0;
  assign reserve_now  = slot_last ? (match.voq_matched & ~voq_drop) : '0;
  assign dispatch_now = (slot_cycle == DispatchCycle) ? voq_dispatched : '0;

  // admissions are counted late in the cycle, so the read is taken off first
  logic [Queues-1:0][OccupancyWidth-1:0] occupancy_base;

  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      occupancy_base[v] = occupancy_count[v] - OccupancyWidth'(dispatch_now[v]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy_count <= '0;
      inflight_count  <= '0;
      credit_count    <= {Queues{CreditWidth'(OmCellsPerPair)}};
    end else begin
      for (int v = 0; v < Queues; v++) begin
        occupancy_count[v] <= occupancy_base[v] + OccupancyWidth'(admit_count[v]);
        inflight_count[v] <= inflight_count[v] + InflightWidth'(reserve_now[v])
            + InflightWidth'(open_now[v]) - InflightWidth'(lost_now[v])
            - InflightWidth'(dispatch_now[v]);
        if (reply_apply[v]) begin
          credit_count[v] <= reply_credits[v];
        end else begin
          credit_count[v] <= credit_count[v] + arrival_count[v] + CreditWidth'(lost_now[v])
              - CreditWidth'(reserve_now[v]) - CreditWidth'(open_now[v]);
        end
      end
    end
  end

  // slot sample: both outcomes are formed from registers, and voq_matched
  // picks one late in cycle 7. A queue unfrozen at this edge joins one slot later.
  logic [Queues-1:0] eligible_if_free;
  logic [Queues-1:0] eligible_if_matched;

  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      logic [  CellBaseWidth-1:0] cell_base;
      logic [CreditBaseWidth-1:0] credit_base;
      logic                       admit_one;
      logic                       admit_two;
      cell_base = CellBaseWidth'(occupancy_count[v]) - CellBaseWidth'(inflight_count[v])
          + CellBaseWidth'(voq_lost[v]) - CellBaseWidth'(voq_open[v]);
      credit_base = CreditBaseWidth'(credit_count[v]) + CreditBaseWidth'(arrival_count[v])
          + CreditBaseWidth'(voq_lost[v]) - CreditBaseWidth'(voq_open[v]);
      admit_one = (admit_count[v] != '0);
      admit_two = (admit_count[v] > AdmitWidth'(1));
      eligible_if_free[v] = ((cell_base != '0) | admit_one) & (credit_base != '0);
      eligible_if_matched[v] = ((cell_base > CellBaseWidth'(1)) | ((cell_base != '0) & admit_one)
          | admit_two) & (credit_base > CreditBaseWidth'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      eligible <= '0;
    end else if (slot_last) begin
      for (int v = 0; v < Queues; v++) begin
        eligible[v] <= control.ctrl.sched_enable & !voq_frozen[v] & !freeze_next[v] &
            ((match.voq_matched[v] & !voq_drop[v]) ? eligible_if_matched[v] : eligible_if_free[v]);
      end
    end
  end

  // credit receive
  logic [Queues-1:0] credit_error;

  always_ff @(posedge clk) begin
    if (rst) begin
      arrival_count <= '0;
    end else begin
      for (int v = 0; v < Queues; v++) begin
        arrival_count[v] <= credit_take[v] ? credit_message[v].count : '0;
      end
    end
  end

  // one IM reports each bad message: the one named by the source field, or
  // IM 0 when the field names no IM
  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      credit_error[v] = (credit_parity(credit_message[v]) != credit_message[v].parity) &
          ((credit_message[v].source == module_index) |
           ((module_index == '0) & (int'(credit_message[v].source) >= Modules)));
    end
  end

  // starvation watchdog
  logic [Queues-1:0] starved;

  akm_voq_watchdog #(
      .Queues(Queues)
  ) u_watchdog (
      .clk      (clk),
      .rst      (rst),
      .slot_last(slot_last),
      .threshold(control.ctrl.watchdog_threshold),
      .in_sample(eligible),
      .granted  (voq_regular | voq_open),
      .starved  (starved)
  );

  // events
  logic                       event_found;
  event_t                     event_next;
  logic    [DroppedWidth-1:0] event_dropped;
  charge_t [  MaxModules-1:0] event_charge;

  akm_voq_events #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links)
  ) u_events (
      .clk               (clk),
      .rst               (rst),
      .module_index      (module_index),
      .location          (location),
      .slot_number       (slot_number),
      .grant_error       (grant_error),
      .grant_error_detail(grant_error_detail),
      .credit_error      (credit_error),
      .timeout_expired   (timeout_expired),
      .starved           (starved),
      .event_found       (event_found),
      .event_next        (event_next),
      .event_dropped     (event_dropped),
      .event_charge      (event_charge)
  );

  // resync requests by egress port p = j*Ports + h of queue v = h*Modules + j, apart from the
  // events, which can be lost on their way to the fault manager
  logic [MaxModules * MaxPorts - 1:0] resync_next;

  always_comb begin
    resync_next = '0;
    for (int j = 0; j < Modules; j++) begin
      for (int h = 0; h < Ports; h++) begin
        resync_next[j*Ports+h] = credit_error[h*Modules+j] || timeout_expired[h*Modules+j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      events.valid         <= 1'b0;
      events.event_info    <= '0;
      events.dropped       <= '0;
      events.charge        <= '0;
      events.resync_ports  <= '0;
      events.resync_module <= 1'b0;
    end else begin
      events.valid         <= event_found;
      events.event_info    <= event_next;
      events.dropped       <= event_dropped;
      events.charge        <= event_charge;
      events.resync_ports  <= resync_next;
      events.resync_module <= 1'b0;
    end
  end

  // indirect reads
  logic                    read_hit;
  logic                    read_error;
  logic [   KindWidth-1:0] read_kind;
  logic [    VoqWidth-1:0] read_voq;
  logic [IndDataWidth-1:0] read_value;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_hit   <= 1'b0;
      read_error <= 1'b0;
      read_kind  <= '0;
      read_voq   <= '0;
    end else begin
      read_hit   <= regs.req_valid & (regs.req_addr[15:12] == IndVoq) &
          (regs.req_addr[11:8] == 4'(module_index));
      read_error <= regs.req_write | (regs.req_addr[7:6] == 2'd3) |
          (int'(regs.req_addr[5:0]) >= Queues);
      read_kind <= regs.req_addr[7:6];
      read_voq <= regs.req_addr[5:0];
    end
  end

  always_comb begin
    read_value = '0;
    for (int v = 0; v < Queues; v++) begin
      if (read_voq == VoqWidth'(v)) begin
        unique case (read_kind)
          KindOccupancy: read_value = IndDataWidth'(occupancy_count[v]);
          KindCredits:   read_value = IndDataWidth'(credit_count[v]);
          KindInflight:  read_value = IndDataWidth'(inflight_count[v]);
          default:       read_value = '0;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      regs.rsp_valid <= 1'b0;
      regs.rsp_error <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      regs.rsp_valid <= read_hit;
      regs.rsp_error <= read_hit & read_error;
      regs.rsp_rdata <= (read_hit && !read_error) ? read_value : '0;
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{regs.req_wdata, control.ctrl.mask_value};

endmodule
