module akm_fault_manager_checker
  import akm_pkg::*;
#(
    parameter int LogEntries    = 32,
    parameter int LogCountWidth = 6,
    parameter int Links         = 8,
    parameter int FabricPorts   = 64,
    parameter int Modules       = 8
) (
    input logic clk,
    input logic rst,

    input logic                     merged_valid,
    input logic                     own_valid,
    input logic                     log_push,
    input logic                     log_own_push,
    input logic [LogCountWidth-1:0] log_count,
    input logic [LogCountWidth-1:0] log_pop,
    input logic                     event_logged,

    input logic                    req_valid,
    input logic [IndAddrWidth-1:0] req_addr,
    input logic                    rsp_valid,
    input logic [IndDataWidth-1:0] rsp_rdata,
    input logic                    rsp_error,

    input logic                   slot_last,
    input logic [ MaxModules-1:0] auto_mask,
    input logic [ MaxModules-1:0] effective_mask,
    input logic [ MaxModules-1:0] software_mask,
    input logic [            3:0] auto_count,
    input logic [            3:0] auto_mask_limit,
    input logic                   mask_update,
    input logic [ MaxModules-1:0] mask_value,
    input logic [      Links-1:0] cross_pending,
    input logic                   serve_valid,
    input logic [FabricPorts-1:0] port_pending,
    input logic [FabricPorts-1:0] port_served,
    input logic [FabricPorts-1:0] port_new,
    input logic [    Modules-1:0] module_pending,
    input logic [    Modules-1:0] module_served,
    input logic [    Modules-1:0] module_new,
    input logic                   resync_update
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst); a_log_bounded :
  assert property (int'(log_count) <= LogEntries);

  a_pop_bounded :
  assert property (log_pop <= log_count);

  a_push_only_with_room :
  assert property (log_push |-> int'(log_count) < LogEntries);

  a_own_push_only_with_room :
  assert property (log_own_push |-> int'(log_count) + int'(log_push) < LogEntries);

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
      log_own_push
  )));

  a_logged_per_event :
  assert property (!$past(rst) |-> event_logged == $past(merged_valid || own_valid));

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

  logic mask_sent_in_slot;

  always_ff @(posedge clk) begin
    if (rst) mask_sent_in_slot <= 1'b0;
    else mask_sent_in_slot <= !slot_last && (mask_sent_in_slot || mask_update);
  end

  a_mask_update_once_per_slot :
  assert property (mask_update |-> !mask_sent_in_slot);

  a_mask_value_stable :
  assert property (!mask_update |-> $stable(mask_value));

  a_crossing_served :
  assert property (cross_pending != '0 |-> serve_valid);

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

  a_resync_served :
  assert property ((port_pending != '0) || (module_pending != '0) |=> resync_update);

  c_log_full :
  cover property (int'(log_count) == LogEntries && merged_valid);
  c_auto_mask :
  cover property (auto_mask != '0);
  c_two_pushes :
  cover property (log_push && log_own_push);

endmodule

bind akm_fault_manager akm_fault_manager_checker #(
    .Links      (Links),
    .FabricPorts(FabricPorts),
    .Modules    (Modules)
) u_fault_manager_checker (
    .clk            (clk),
    .rst            (rst),
    .merged_valid   (merged.valid),
    .own_valid      (own_valid),
    .log_push       (log_push),
    .log_own_push   (log_own_push),
    .log_count      (log_count),
    .log_pop        (log_pop),
    .event_logged   (event_logged),
    .req_valid      (regs.req_valid),
    .req_addr       (regs.req_addr),
    .rsp_valid      (regs.rsp_valid),
    .rsp_rdata      (regs.rsp_rdata),
    .rsp_error      (regs.rsp_error),
    .slot_last      (slot_last),
    .auto_mask      (auto_mask),
    .effective_mask (effective_mask),
    .software_mask  (software_mask),
    .auto_count     (auto_count),
    .auto_mask_limit(auto_mask_limit),
    .mask_update    (mask_update),
    .mask_value     (mask_value),
    .cross_pending  (cross_pending),
    .serve_valid    (serve_valid),
    .port_pending   (port_pending),
    .port_served    (port_served),
    .port_new       (port_new),
    .module_pending (module_pending),
    .module_served  (module_served),
    .module_new     (module_new),
    .resync_update  (resync_update)
);
