module akm_resync_cover
  import akm_pkg::*;
#(
    parameter int Queues = 64
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    input logic                                       slot_last,
    input logic                                       resync_update,
    input resync_scope_e                              resync_scope,
    input credit_msg_t   [Queues-1:0]                 credit_message,
    input logic          [Queues-1:0]                 voq_frozen,
    input logic          [Queues-1:0]                 freeze_now,
    input logic          [Queues-1:0][EpochWidth-1:0] epoch,
    input logic          [Queues-1:0]                 reply_apply,
    input logic          [Queues-1:0]                 timeout_expired
);

  localparam int QueueCountWidth = $clog2(Queues + 1);

  logic [         Queues-1:0] message_ours;
  logic [         Queues-1:0] credit_while_frozen;
  logic [         Queues-1:0] stale_epoch;
  logic [         Queues-1:0] credit_at_freeze;
  logic [QueueCountWidth-1:0] frozen_count;
  logic                       reply_any;
  logic                       timeout_any;

  // credit returns that meet a resync
  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      message_ours[v] = credit_message[v].valid &&
          (credit_message[v].source == module_index) &&
          (credit_parity(credit_message[v]) == credit_message[v].parity);
      credit_while_frozen[v] = message_ours[v] && !credit_message[v].reply && voq_frozen[v];
      stale_epoch[v] = message_ours[v] && (credit_message[v].epoch != epoch[v]);
      credit_at_freeze[v] = message_ours[v] && !credit_message[v].reply && freeze_now[v];
    end
  end

  assign frozen_count = QueueCountWidth'($countones(voq_frozen));
  assign reply_any    = (reply_apply != '0);
  assign timeout_any  = (timeout_expired != '0);

  covergroup cg_resync @(posedge clk);
    option.per_instance = 0;

    scope: coverpoint resync_scope iff (!rst && resync_update) {
      bins one_port = {ResyncPort}; bins one_module = {ResyncModule}; bins all_ports = {ResyncAll};
    }

    frozen: coverpoint frozen_count iff (!rst && slot_last) {
      bins none = {0}; bins one = {1}; bins several = {[2 : Queues - 1]}; bins all = {Queues};
    }

    by_reply: coverpoint reply_any iff (!rst) {bins ended = {1'b1};}

    by_timeout: coverpoint timeout_any iff (!rst) {bins ended = {1'b1};}
  endgroup

  covergroup cg_resync_race @(posedge clk);
    option.per_instance = 0;

    at_freeze: coverpoint (credit_at_freeze != '0) iff (!rst) {bins seen = {1'b1};}

    while_frozen: coverpoint (credit_while_frozen != '0) iff (!rst) {bins seen = {1'b1};}

    epoch_stale: coverpoint (stale_epoch != '0) iff (!rst) {bins seen = {1'b1};}
  endgroup

  cg_resync resync_cover = new();
  cg_resync_race resync_race_cover = new();

endmodule
