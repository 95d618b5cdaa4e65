module akm_ingress_port_checker
  import akm_pkg::*;
#(
    parameter int Modules   = 8,
    parameter int Ports     = 8,
    parameter int PortIndex = 0
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [   ModuleWidth-1:0]                module_index,
    input logic                                     s_axis_tvalid,
    input logic                                     s_axis_tready,
    input logic [     BeatWidth-1:0]                s_axis_tdata,
    input logic                                     s_axis_tlast,
    input logic [SlotCycleWidth-1:0]                slot_cycle,
    input logic [               1:0][CellBeats-1:0] occupied,
    input logic                                     store_beat,
    input logic                                     target_slot,
    input logic [BeatIndexWidth-1:0]                target_beat,
    input logic                                     write_active,
    input logic                                     write_slot_now,
    input logic [BeatIndexWidth-1:0]                write_beat,
    input logic                                     pending_valid,
    input logic                                     write_start,
    input logic                                     write_valid,
    input logic                                     write_first,
    input logic                                     reserve,
    input logic                                     reserve_ready,
    input logic                                     admit_valid,
    input logic [      VoqWidth-1:0]                admit_voq,
    input logic [              63:0]                blocked,
    input logic                                     event_valid,
    input logic                                     req_valid,
    input logic [  IndAddrWidth-1:0]                req_addr,
    input logic                                     rsp_valid,
    input logic                                     rsp_error,
    input logic [  IndDataWidth-1:0]                rsp_rdata
);

  int fabric_port;

  assign fabric_port = int'(module_index) * Ports + PortIndex;

  // reset, exempt from the default disable below
  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !s_axis_tready);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // module index tied off below the module count
  a_index_in_range :
  assert property (!$isunknown(module_index) && int'(module_index) < Modules);
  a_index_stable :
  assert property (!rst ##1 !rst |-> $stable(module_index));

  // axi source holds a refused beat
  a_source_holds :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ));

  // staging never overflows, and tready falls only with both cells in use
  a_no_overwrite :
  assert property (store_beat |-> !occupied[target_slot][target_beat]
      || (write_active && (write_slot_now == target_slot) && (write_beat == target_beat)));
  a_ready_low_when_full :
  assert property (!rst && !s_axis_tready |-> (occupied[0] != '0) && (occupied[1] != '0));
  a_ready_known :
  assert property (!$isunknown(s_axis_tready));

  // admission
  a_admit_reserves :
  assert property (admit_valid == reserve);
  a_admit_allowed :
  assert property (admit_valid |-> reserve_ready && !blocked[admit_voq]);
  a_one_unwritten_cell :
  assert property (admit_valid |-> !pending_valid || write_start);
  a_admit_known :
  assert property (!$isunknown(admit_valid) && (!admit_valid || !$isunknown(admit_voq)));
  a_write_follows_admit :
  assert property (admit_valid |-> ##[1:8] write_first);

  // write at the port phase, 8 beats in a row
  a_first_at_phase :
  assert property (write_first |-> beat_index(slot_cycle, PortIndex) == '0);
  a_write_run :
  assert property (write_first |-> ##1 (write_valid && !write_first) [* CellBeats - 1]);
  a_write_has_first :
  assert property (write_valid && !write_first |-> $past(write_valid));
  a_write_known :
  assert property (!$isunknown(write_valid));

  // indirect answer
  logic addressed;

  assign addressed = req_valid && (req_addr[15:12] == IndIngress)
      && (int'(req_addr[11:6]) == fabric_port);

  a_answer_time :
  assert property (addressed |-> ##2 rsp_valid);
  a_answer_cause :
  assert property (rsp_valid |-> $past(addressed, 2));
  a_answer_idle :
  assert property (!rsp_valid |-> !rsp_error && (rsp_rdata == '0));
  a_event_known :
  assert property (!$isunknown(event_valid));

endmodule

bind akm_ingress_port akm_ingress_port_checker #(
    .Modules  (Modules),
    .Ports    (Ports),
    .PortIndex(PortIndex)
) u_ingress_port_checker (
    .clk           (clk),
    .rst           (rst),
    .module_index  (module_index),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tlast  (s_axis_tlast),
    .slot_cycle    (slot_cycle),
    .occupied      (occupied),
    .store_beat    (store_beat),
    .target_slot   (target_slot),
    .target_beat   (target_beat),
    .write_active  (write_active),
    .write_slot_now(write_slot_now),
    .write_beat    (write_beat),
    .pending_valid (pending_valid),
    .write_start   (write_start),
    .write_valid   (buffer_write.valid),
    .write_first   (buffer_write.first),
    .reserve       (buffer_write.reserve),
    .reserve_ready (buffer_write.reserve_ready),
    .admit_valid   (admit.valid),
    .admit_voq     (admit.voq),
    .blocked       (admit.blocked),
    .event_valid   (events.valid),
    .req_valid     (regs.req_valid),
    .req_addr      (regs.req_addr),
    .rsp_valid     (regs.rsp_valid),
    .rsp_error     (regs.rsp_error),
    .rsp_rdata     (regs.rsp_rdata)
);
