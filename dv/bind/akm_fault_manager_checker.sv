module akm_fault_manager_checker
  import akm_pkg::*;
#(
    parameter int LogEntries    = 64,
    parameter int LogCountWidth = 7,
    parameter int Links         = 8,
    parameter int FabricPorts   = 64,
    parameter int Modules       = 8,
    parameter int Ports         = 8
) (
    input logic clk,
    input logic rst,

    input logic                     low_valid,
    input logic                     high_valid,
    input logic                     log_push,
    input logic                     log_second_push,
    input logic [LogCountWidth-1:0] log_count,
    input logic [LogCountWidth-1:0] log_pop,
    input logic [             31:0] log_overflow,
    input logic [ DroppedWidth-1:0] low_dropped,
    input logic [ DroppedWidth-1:0] high_dropped,
    input logic [             31:0] lost_count,
    input logic                     event_logged,
    input logic                     log_overflowed,

    input logic                    req_valid,
    input logic [IndAddrWidth-1:0] req_addr,
    input logic                    rsp_valid,
    input logic [IndDataWidth-1:0] rsp_rdata,
    input logic                    rsp_error,

    input logic                   slot_last,
    input logic [ MaxModules-1:0] auto_mask,
    input logic [ MaxModules-1:0] effective_mask,
    input logic [ MaxModules-1:0] software_mask,
    input logic [ MaxModules-1:0] clear_cm,
    input logic [            3:0] auto_count,
    input logic [            3:0] auto_mask_limit,
    input logic                   mask_update,
    input logic [ MaxModules-1:0] mask_value,
    input logic [      Links-1:0] cross_waiting,
    input logic                   serve_valid,
    input logic [FabricPorts-1:0] port_pending,
    input logic [FabricPorts-1:0] port_served,
    input logic [FabricPorts-1:0] port_new,
    input logic [    Modules-1:0] module_pending,
    input logic [    Modules-1:0] module_served,
    input logic [    Modules-1:0] module_new,
    input logic                   all_pending,
    input logic                   all_new,

    input logic                                resync_update,
    input resync_scope_e                       resync_scope,
    input logic          [FabricPortWidth-1:0] resync_index,
    input logic          [      SlotWidth-1:0] slot_number
);

  default clocking @(posedge clk);
  endclocking

  // log occupancy and losses from the merged events alone
  logic       first_fits;
  logic       second_fits;
  logic [1:0] log_lost;

  assign first_fits  = low_valid && (int'(log_count) < LogEntries);
  assign second_fits = high_valid && (int'(log_count) + int'(first_fits) < LogEntries);
  assign log_lost    = 2'(low_valid && !first_fits) + 2'(high_valid && !second_fits);

  default disable iff (rst); a_log_bounded :
  assert property (int'(log_count) <= LogEntries);

  a_pop_bounded :
  assert property (log_pop <= log_count);

  a_push_with_room :
  assert property (log_push == first_fits && log_second_push == second_fits);

  a_count_follows :
  assert property (!$past(
      rst
  ) |-> log_count == $past(
      log_count
  ) - $past(
      log_pop
  ) + LogCountWidth'($past(
      log_push
  )) + LogCountWidth'($past(
      log_second_push
  )));

  // every event that finds the log full adds one to LOG_OVERFLOW
  a_log_overflow_exact :
  assert property (!$past(rst) |-> log_overflow == $past(log_overflow) + 32'($past(log_lost)));

  // class 6 adds every event lost before the log, two cycles after the merges report it
  a_lost_count_exact :
  assert property (!$past(
      rst, 2
  ) |-> lost_count == $past(
      lost_count
  ) + 32'($past(
      low_dropped, 2
  )) + 32'($past(
      high_dropped, 2
  )));

  a_logged_per_event :
  assert property (!$past(rst) |-> event_logged == $past(low_valid || high_valid));

  a_overflow_pulse :
  assert property (!$past(
      rst
  ) |-> log_overflowed == $past(
      (log_lost != 0) || (low_dropped != 0) || (high_dropped != 0)
  ));

  a_response_timing :
  assert property (rsp_valid == $past(
      req_valid && (req_addr[15:12] == IndFault || req_addr[15:12] == IndLink), 2
  ));

  a_quiet_when_not_addressed :
  assert property (!rsp_valid |-> rsp_rdata == '0 && !rsp_error);

  // masks
  a_effective_mask :
  assert property ((effective_mask & ~(software_mask | auto_mask)) == '0);

  a_auto_mask_within_limit :
  assert property (!$past(
      rst
  ) && ((auto_mask & ~$past(
      auto_mask
  )) != '0) |-> $past(
      auto_count < auto_mask_limit
  ));

  a_auto_mask_one_at_a_time :
  assert property ($onehot0(auto_mask & ~$past(auto_mask)));

  // a cm's counts are cleared exactly when its effective bit falls
  a_clear_on_fall :
  assert property (!$past(rst) |-> clear_cm == ($past(effective_mask) & ~effective_mask));

  logic mask_sent_in_slot;

  always_ff @(posedge clk) begin
    if (rst) mask_sent_in_slot <= 1'b0;
    else mask_sent_in_slot <= !slot_last && (mask_sent_in_slot || mask_update);
  end

  a_mask_update_once_per_slot :
  assert property (mask_update |-> !mask_sent_in_slot);

  a_mask_value_stable :
  assert property (!mask_update |-> $stable(mask_value));

  // a changed mask goes out in the next cycle unless the slot of that cycle already had one
  a_mask_sent_when_free :
  assert property ((effective_mask != mask_value)
                   && (slot_last || !(mask_sent_in_slot || mask_update))
                   |=> mask_update && (mask_value == $past(
      effective_mask
  )));

  a_mask_update_only_on_change :
  assert property (mask_update |-> mask_value != $past(mask_value));

  a_crossing_served :
  assert property (cross_waiting != '0 |-> serve_valid);

  // resync requests are kept until a broadcast covers them
  for (genvar port = 0; port < FabricPorts; port++) begin : g_port
    a_port_kept :
    assert property (port_pending[port] && !port_served[port] |=> port_pending[port]);
    a_port_taken :
    assert property (port_new[port] |=> port_pending[port]);
  end

  for (genvar om = 0; om < Modules; om++) begin : g_module
    a_module_kept :
    assert property (module_pending[om] && !module_served[om] |=> module_pending[om]);
    a_module_taken :
    assert property (module_new[om] |=> module_pending[om]);
  end

  // Broadcasts that cover one port are at least ResyncSpacing slots apart, because every
  // reply of the first must be applied before the second advances the epoch.
  localparam int ResyncSpacing = 7;
  localparam int ResyncWaitCycles = ResyncSpacing * SlotCycles + 1;

  logic [FabricPorts-1:0]                covered;
  logic [FabricPorts-1:0]                recent;
  logic [FabricPorts-1:0][SlotWidth-1:0] recent_slot;

  always_comb begin
    for (int port = 0; port < FabricPorts; port++) begin
      covered[port] = resync_update && ((resync_scope == ResyncAll)
          || (resync_scope == ResyncModule && int'(resync_index) == port / Ports)
          || (resync_scope == ResyncPort && int'(resync_index) == port));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      recent      <= '0;
      recent_slot <= '0;
    end else begin
      for (int port = 0; port < FabricPorts; port++) begin
        if (covered[port]) begin
          recent[port]      <= 1'b1;
          recent_slot[port] <= slot_number;
        end else if (SlotWidth'(slot_number - recent_slot[port]) >= SlotWidth'(ResyncSpacing)) begin
          recent[port] <= 1'b0;
        end
      end
    end
  end

  for (genvar port = 0; port < FabricPorts; port++) begin : g_spacing
    a_resync_spacing :
    assert property (covered[port] && recent[port]
                     |-> SlotWidth'(slot_number - recent_slot[port]) >= SlotWidth'(ResyncSpacing));
  end

  // a waiting request is broadcast, or another one is, once its window has run out
  a_resync_served :
  assert property ((port_pending != '0) || (module_pending != '0) || all_pending
                   |-> ##[1:ResyncWaitCycles] resync_update);

  c_resync_spaced :
  cover property ((covered & recent) != '0);

  // Every request is broadcast within its bound from the cycle in which it becomes pending.
  // The record is kept from the request inputs and the broadcasts alone. A broadcast covers
  // the requests pending in the cycle before it, so a request that becomes pending in the
  // cycle of a broadcast waits for the next one.
  localparam int WindowCycles = ResyncSpacing * SlotCycles;
  localparam int FabricWait = WindowCycles;
  localparam int ModuleAloneWait = WindowCycles + Modules - 1;
  localparam int ModuleWait = 2 * WindowCycles + Modules - 2;
  localparam int PortAloneWait = WindowCycles + FabricPorts + Modules - 2;
  localparam int PortWait = 3 * WindowCycles + FabricPorts + 2 * Modules - 5;
  localparam int WaitWidth = $clog2(PortWait + 2);

  typedef logic [WaitWidth-1:0] wait_t;

  logic  [    Modules-1:0] module_covered;
  logic                    all_covered;
  logic  [FabricPorts-1:0] port_fresh;
  logic  [FabricPorts-1:0] port_waiting;
  logic  [FabricPorts-1:0] port_overtaken;
  logic  [FabricPorts-1:0] port_wider;
  wait_t [FabricPorts-1:0] port_age;
  logic  [    Modules-1:0] module_fresh;
  logic  [    Modules-1:0] module_waiting;
  logic  [    Modules-1:0] module_overtaken;
  wait_t [    Modules-1:0] module_age;
  logic                    all_fresh;
  logic                    all_waiting;
  wait_t                   all_age;

  logic                    all_pending_now;

  assign all_covered = resync_update && (resync_scope == ResyncAll);
  assign all_pending_now = all_fresh || (all_waiting && !all_covered);

  always_comb begin
    for (int om = 0; om < Modules; om++) begin
      module_covered[om] = resync_update && ((resync_scope == ResyncAll)
          || (resync_scope == ResyncModule && int'(resync_index) == om));
    end
    for (int port = 0; port < FabricPorts; port++) begin
      port_wider[port] = module_fresh[port/Ports]
          || (module_waiting[port/Ports] && !module_covered[port/Ports]) || all_pending_now;
    end
  end

  function automatic wait_t aged(input logic remaining, input logic fresh, input wait_t age);
    if (remaining) return (age == '1) ? age : age + 1'b1;
    return fresh ? wait_t'(1) : '0;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      port_fresh       <= '0;
      port_waiting     <= '0;
      port_overtaken   <= '0;
      port_age         <= '0;
      module_fresh     <= '0;
      module_waiting   <= '0;
      module_overtaken <= '0;
      module_age       <= '0;
      all_fresh        <= 1'b0;
      all_waiting      <= 1'b0;
      all_age          <= '0;
    end else begin
      port_fresh   <= port_new;
      module_fresh <= module_new;
      all_fresh    <= all_new;
      for (int port = 0; port < FabricPorts; port++) begin
        port_waiting[port] <= (port_waiting[port] && !covered[port]) || port_fresh[port];
        port_age[port] <= aged(
            port_waiting[port] && !covered[port], port_fresh[port], port_age[port]
        );
        port_overtaken[port] <= (port_wider[port]
            && (port_fresh[port] || (port_waiting[port] && !covered[port])))
            || (port_overtaken[port] && port_waiting[port] && !covered[port]);
      end
      for (int om = 0; om < Modules; om++) begin
        module_waiting[om] <= (module_waiting[om] && !module_covered[om]) || module_fresh[om];
        module_age[om] <= aged(
            module_waiting[om] && !module_covered[om], module_fresh[om], module_age[om]
        );
        module_overtaken[om] <= (all_pending_now
            && (module_fresh[om] || (module_waiting[om] && !module_covered[om])))
            || (module_overtaken[om] && module_waiting[om] && !module_covered[om]);
      end
      all_waiting <= (all_waiting && !all_covered) || all_fresh;
      all_age     <= aged(all_waiting && !all_covered, all_fresh, all_age);
    end
  end

  for (genvar port = 0; port < FabricPorts; port++) begin : g_port_wait
    a_port_wait :
    assert property (port_waiting[port] && !covered[port]
                     |-> int'(port_age[port])
                         < ((port_overtaken[port] || port_wider[port]) ? PortWait : PortAloneWait));
  end

  for (genvar om = 0; om < Modules; om++) begin : g_module_wait
    a_module_wait :
    assert property (module_waiting[om] && !module_covered[om]
                     |-> int'(module_age[om])
                         < ((module_overtaken[om] || all_pending_now) ?
                            ModuleWait : ModuleAloneWait));
  end

  a_fabric_wait :
  assert property (all_waiting && !all_covered |-> int'(all_age) < FabricWait);

  // the highest port served past its own window by the pointer alone
  c_port_waits_past_window :
  cover property (port_waiting[FabricPorts-1] && covered[FabricPorts-1]
                  && !port_overtaken[FabricPorts-1] && !port_wider[FabricPorts-1]
                  && int'(port_age[FabricPorts-1]) > WindowCycles);

  c_port_overtaken :
  cover property ((port_waiting & covered & port_overtaken) != '0);

  c_log_full :
  cover property (int'(log_count) == LogEntries && low_valid);
  c_auto_mask :
  cover property (auto_mask != '0);
  c_two_pushes :
  cover property (log_push && log_second_push);
  c_unmask :
  cover property (clear_cm != '0);

endmodule

bind akm_fault_manager akm_fault_manager_checker #(
    .Links      (Links),
    .FabricPorts(FabricPorts),
    .Modules    (Modules),
    .Ports      (Ports)
) u_fault_manager_checker (
    .clk            (clk),
    .rst            (rst),
    .low_valid      (low_merged.valid),
    .high_valid     (high_merged.valid),
    .log_push       (log_push),
    .log_second_push(log_second_push),
    .log_count      (log_count),
    .log_pop        (log_pop),
    .log_overflow   (log_overflow),
    .low_dropped    (low_merged.dropped),
    .high_dropped   (high_merged.dropped),
    .lost_count     (class_count[OverflowClass]),
    .event_logged   (event_logged),
    .log_overflowed (log_overflowed),
    .req_valid      (regs.req_valid),
    .req_addr       (regs.req_addr),
    .rsp_valid      (regs.rsp_valid),
    .rsp_rdata      (regs.rsp_rdata),
    .rsp_error      (regs.rsp_error),
    .slot_last      (slot_last),
    .auto_mask      (auto_mask),
    .effective_mask (effective_mask),
    .software_mask  (software_mask),
    .clear_cm       (u_masking.clear_cm),
    .auto_count     (u_masking.auto_count),
    .auto_mask_limit(auto_mask_limit),
    .mask_update    (mask_update),
    .mask_value     (mask_value),
    .cross_waiting  (u_masking.cross_waiting),
    .serve_valid    (u_masking.serve_valid),
    .port_pending   (port_pending),
    .port_served    (port_served),
    .port_new       (port_new),
    .module_pending (module_pending),
    .module_served  (module_served),
    .module_new     (module_new),
    .all_pending    (all_pending),
    .all_new        (all_new),
    .resync_update  (resync_update),
    .resync_scope   (resync_scope),
    .resync_index   (resync_index),
    .slot_number    (slot_number)
);

// Masking and link error counts against the errors detected in the units, delayed by the
// specified latency: a charge detected in cycle c is in the count from cycle c + 4. The
// events that units lose are checked against their own holding places.
module akm_fault_path_checker
  import akm_pkg::*;
#(
    parameter  int N            = 8,
    parameter  int M            = 8,
    parameter  int K            = 8,
    localparam int Latency      = 4,
    localparam int CountWidth   = 16,
    localparam int CounterWidth = 32
) (
    input logic clk
);

  typedef logic [M-1:0][7:0] per_cm_t;

  logic rst;
  assign rst = u_fault_manager.rst;

  // detections per cycle, by the units' own checks
  per_cm_t detected;
  logic [K-1:0][M-1:0][LinkErrorKinds-1:0][7:0] detected_link;

  logic [K-1:0][M-1:0] grant_error;
  logic [M-1:0][K-1:0] missing_accept;
  logic [K-1:0][M-1:0] cell_bad;
  logic [K-1:0][M-1:0] cell_sideband;
  logic [K-1:0][M-1:0] cell_poisoned;
  logic [K-1:0][M-1:0][K-1:0] lost_new;
  logic [K-1:0][M-1:0] unexpected;

  for (genvar i = 0; i < K; i++) begin : g_im_detect
    assign grant_error[i] = g_im[i].u_input_module.u_voq_manager.grant_error;
  end

  for (genvar r = 0; r < M; r++) begin : g_cm_detect
    for (genvar i = 0; i < K; i++) begin : g_link
      assign missing_accept[r][i] =
          (g_cm[r].u_central_module.u_central_arbiter.slot_cycle == SlotCycleWidth'(AcceptCycle))
          && !g_cm[r].u_central_module.u_central_arbiter.accept_bad[i]
          && g_cm[r].u_central_module.u_central_arbiter.grant_issued[i].valid
          && !g_cm[r].u_central_module.u_central_arbiter.grant_issued[i].open
          && !g_cm[r].u_central_module.u_central_arbiter.accept_in[i].valid;
    end
  end

  for (genvar j = 0; j < K; j++) begin : g_om_detect
    for (genvar r = 0; r < M; r++) begin : g_link
      assign cell_bad[j][r] = g_om[j].u_output_module.g_receiver[r].u_link_receiver.cell_bad_event;
      assign cell_sideband[j][r] =
          g_om[j].u_output_module.g_receiver[r].u_link_receiver.cell_sideband;
      assign cell_poisoned[j][r] =
          g_om[j].u_output_module.g_receiver[r].u_link_receiver.cell_poisoned;
      assign lost_new[j][r] = g_om[j].u_output_module.g_receiver[r].u_link_receiver.lost_new;
      assign unexpected[j][r] = g_om[j].u_output_module.g_receiver[r].u_link_receiver.unexpected
          || g_om[j].u_output_module.g_receiver[r].u_link_receiver.misaligned;
    end
  end

  always_comb begin
    detected = '0;
    detected_link = '0;
    for (int r = 0; r < M; r++) begin
      for (int i = 0; i < K; i++) begin
        detected[r] = detected[r] + 8'(grant_error[i][r]) + 8'(missing_accept[r][i]);
      end
      for (int j = 0; j < K; j++) begin
        detected_link[j][r][LinkErrorSideband] = 8'(cell_bad[j][r] && cell_sideband[j][r]);
        detected_link[j][r][LinkErrorCrc] = 8'(cell_bad[j][r] && !cell_sideband[j][r]
            && !cell_poisoned[j][r]);
        detected_link[j][r][LinkErrorLost] = 8'($countones(lost_new[j][r]));
        detected_link[j][r][LinkErrorUnexpected] = 8'(unexpected[j][r]);
        for (int kind = 0; kind < LinkErrorKinds; kind++) begin
          detected[r] = detected[r] + detected_link[j][r][kind];
        end
      end
    end
  end

  // model counts, cleared with the fault manager's clear, which its own checker ties to the mask
  per_cm_t detected_delay[Latency-1];
  logic [K-1:0][M-1:0][LinkErrorKinds-1:0][7:0] link_delay[Latency-1];
  logic [M-1:0][CountWidth-1:0] model_count;
  logic [K-1:0][M-1:0][LinkErrorKinds-1:0][CounterWidth-1:0] model_link;
  logic [MaxModules-1:0] clear_cm;

  assign clear_cm = u_fault_manager.u_masking.clear_cm;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int stage = 0; stage < Latency - 1; stage++) begin
        detected_delay[stage] <= '0;
        link_delay[stage] <= '0;
      end
      model_count <= '0;
      model_link  <= '0;
    end else begin
      detected_delay[0] <= detected;
      link_delay[0] <= detected_link;
      for (int stage = 1; stage < Latency - 1; stage++) begin
        detected_delay[stage] <= detected_delay[stage-1];
        link_delay[stage] <= link_delay[stage-1];
      end
      for (int r = 0; r < M; r++) begin
        if (clear_cm[r]) begin
          model_count[r] <= '0;
        end else if (int'(model_count[r]) + int'(detected_delay[Latency-2][r])
                     >= (1 << CountWidth)) begin
          model_count[r] <= '1;
        end else begin
          model_count[r] <= model_count[r] + CountWidth'(detected_delay[Latency-2][r]);
        end
        for (int j = 0; j < K; j++) begin
          for (int kind = 0; kind < LinkErrorKinds; kind++) begin
            if (clear_cm[r]) model_link[j][r][kind] <= '0;
            else
              model_link[j][r][kind] <= model_link[j][r][kind]
                + CounterWidth'(link_delay[Latency-2][j][r][kind]);
          end
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  for (genvar r = 0; r < M; r++) begin : g_count
    a_masking_count_exact :
    assert property (disable iff (rst) u_fault_manager.u_masking.mask_count[r] == model_count[r]);

    for (genvar j = 0; j < K; j++) begin : g_om_count
      for (genvar kind = 0; kind < LinkErrorKinds; kind++) begin : g_kind
        a_link_count_exact :
        assert property (disable iff (rst)
            u_fault_manager.u_masking.link_count[j][r][kind] == model_link[j][r][kind]);
      end
    end
  end

  c_charges_together :
  cover property (detected[0] > 1);

  // an ingress port pops one event, then holds at most two
  for (genvar i = 0; i < K; i++) begin : g_ingress_lost
    for (genvar h = 0; h < N; h++) begin : g_port
      int held_after_pop;
      int raised;
      int lost;

      always_comb begin
        held_after_pop = int'(g_im[i].u_input_module.g_ingress[h].u_ingress_port.event_count);
        if (held_after_pop > 0) held_after_pop--;
        raised = int'(g_im[i].u_input_module.g_ingress[h].u_ingress_port.check_fail)
            + int'(g_im[i].u_input_module.g_ingress[h].u_ingress_port.limit_drop);
        lost = (held_after_pop + raised > 2) ? held_after_pop + raised - 2 : 0;
      end

      a_ingress_lost_exact :
      assert property (disable iff (rst) !$past(
          rst
      ) |-> int'(g_im[i].u_input_module.g_ingress[h].u_ingress_port.events.dropped) == $past(
          lost
      ));
    end
  end

  // the voq manager loses a repeat of a source that still waits in its class
  for (genvar i = 0; i < K; i++) begin : g_voq_lost
    int lost;

    always_comb begin
      lost = $countones(g_im[i].u_input_module.u_voq_manager.u_events.u_grant_class.detect
          & g_im[i].u_input_module.u_voq_manager.u_events.u_grant_class.kept);
      lost += $countones(
          g_im[i].u_input_module.u_voq_manager.u_events.g_queue_class[1].u_class.detect
          & g_im[i].u_input_module.u_voq_manager.u_events.g_queue_class[1].u_class.kept
      );
      lost += $countones(
          g_im[i].u_input_module.u_voq_manager.u_events.g_queue_class[2].u_class.detect
          & g_im[i].u_input_module.u_voq_manager.u_events.g_queue_class[2].u_class.kept
      );
      lost += $countones(
          g_im[i].u_input_module.u_voq_manager.u_events.g_queue_class[3].u_class.detect
          & g_im[i].u_input_module.u_voq_manager.u_events.g_queue_class[3].u_class.kept
      );
    end

    a_voq_lost_exact :
    assert property (disable iff (rst) !$past(
        rst
    ) |-> int'(g_im[i].u_input_module.u_voq_manager.events.dropped) == $past(
        lost
    ));
  end

  // a link receiver loses a raise of a kind that still waits
  for (genvar j = 0; j < K; j++) begin : g_receiver_lost
    for (genvar r = 0; r < M; r++) begin : g_link
      int lost;

      assign lost = $countones(
          g_om[j].u_output_module.g_receiver[r].u_link_receiver.kind_raise
          & g_om[j].u_output_module.g_receiver[r].u_link_receiver.kind_pending
          & ~g_om[j].u_output_module.g_receiver[r].u_link_receiver.kind_take
      );

      a_receiver_lost_exact :
      assert property (disable iff (rst) !$past(
          rst
      ) |-> int'(g_om[j].u_output_module.g_receiver[r].u_link_receiver.events.dropped) == $past(
          lost
      ));
    end
  end

endmodule

bind akm_fabric akm_fault_path_checker #(
    .N(N),
    .M(M),
    .K(K)
) u_fault_path_checker (.clk(clk));
