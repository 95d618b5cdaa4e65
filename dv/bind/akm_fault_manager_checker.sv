module akm_fault_manager_checker
  import akm_pkg::*;
#(
    parameter int LogEntries    = 32,
    parameter int LogCountWidth = 6
) (
    input logic clk,
    input logic rst,

    input logic                     merged_valid,
    input logic                     log_push,
    input logic [LogCountWidth-1:0] log_count,
    input logic [LogCountWidth-1:0] log_pop,
    input logic                     event_logged,

    input logic                    req_valid,
    input logic [IndAddrWidth-1:0] req_addr,
    input logic                    rsp_valid,
    input logic [IndDataWidth-1:0] rsp_rdata,
    input logic                    rsp_error
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst); a_log_bounded :
  assert property (int'(log_count) <= LogEntries);

  a_pop_bounded :
  assert property (log_pop <= log_count);

  a_push_only_with_room :
  assert property (log_push |-> int'(log_count) < LogEntries);

  a_count_follows :
  assert property (!$past(
      rst
  ) |-> log_count == $past(
      log_count
  ) - $past(
      log_pop
  ) + LogCountWidth'($past(
      log_push
  )));

  a_logged_per_event :
  assert property (!$past(rst) |-> event_logged == $past(merged_valid));

  a_response_timing :
  assert property (rsp_valid == $past(req_valid && req_addr[15:12] == IndFault, 2));

  a_quiet_when_not_addressed :
  assert property (!rsp_valid |-> rsp_rdata == '0 && !rsp_error);

  c_log_full :
  cover property (int'(log_count) == LogEntries && merged_valid);

endmodule

bind akm_fault_manager akm_fault_manager_checker u_fault_manager_checker (
    .clk         (clk),
    .rst         (rst),
    .merged_valid(merged.valid),
    .log_push    (log_push),
    .log_count   (log_count),
    .log_pop     (log_pop),
    .event_logged(event_logged),
    .req_valid   (regs.req_valid),
    .req_addr    (regs.req_addr),
    .rsp_valid   (regs.rsp_valid),
    .rsp_rdata   (regs.rsp_rdata),
    .rsp_error   (regs.rsp_error)
);
