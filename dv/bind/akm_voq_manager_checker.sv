module akm_voq_manager_checker
  import akm_pkg::*;
#(
    parameter  int Modules        = 8,
    parameter  int Ports          = 8,
    parameter  int Links          = 8,
    parameter  int OccupancyWidth = 10,
    parameter  int InflightWidth  = 2,
    localparam int Queues         = Modules * Ports
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    input logic [SlotCycleWidth-1:0] slot_cycle,

    input logic [Queues-1:0][OccupancyWidth-1:0] occupancy_count,
    input logic [Queues-1:0][ InflightWidth-1:0] inflight_count,
    input logic [Queues-1:0][   CreditWidth-1:0] credit_count,
    input logic [Queues-1:0][   CreditWidth-1:0] arrival_count,
    input logic [Queues-1:0]                     eligible,
    input logic [Queues-1:0]                     lost_now,
    input logic [Queues-1:0]                     open_now,
    input logic [Queues-1:0]                     reserve_now,
    input logic [Queues-1:0]                     dispatch_now,

    input logic [ Links-1:0] link_enable,
    input logic [Queues-1:0] voq_frozen,
    input logic [Queues-1:0] reply_apply,
    input logic [Queues-1:0] timeout_expired,
    input logic [Queues-1:0] freeze_next,

    input logic [ Links-1:0]               match_valid,
    input logic [ Links-1:0][VoqWidth-1:0] match_voq,
    input logic [Queues-1:0]               voq_matched,
    input logic [ Links-1:0]               grant_ok,

    input request_t [Links-1:0] request_message,
    input grant_t   [Links-1:0] grant_message,
    input accept_t  [Links-1:0] accept_message,

    input logic [  Ports-1:0]                              admit_valid,
    input logic [  Ports-1:0][VoqWidth-1:0]                admit_voq,
    input logic [  Links-1:0]                              dispatch_request,
    input logic [  Links-1:0][VoqWidth-1:0]                dispatch_queue,
    input logic [Modules-1:0][   Links-1:0]                notice_valid,
    input logic [Modules-1:0][   Links-1:0][PortWidth-1:0] notice_port,
    input logic [Modules-1:0]                              notice_parity,

    input logic                           event_valid,
    input event_code_e                    event_code,
    input logic                           req_valid,
    input logic        [             7:0] req_target,
    input logic                           rsp_valid,
    input logic                           rsp_error,
    input logic        [IndDataWidth-1:0] rsp_rdata
);

  localparam int MaxInflight = 2;
  localparam int QueueIndexWidth = (Queues > 1) ? $clog2(Queues) : 1;
  localparam logic [SlotCycleWidth-1:0] LastCycle = SlotCycleWidth'(LastSlotCycle);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // module index tied off below the module count
  a_index_in_range :
  assert property (!$isunknown(module_index) && int'(module_index) < Modules);
  a_index_stable :
  assert property (!rst ##1 !rst |-> $stable(module_index));

  function automatic logic [Links-1:0] match_hits(input logic [Links-1:0][VoqWidth-1:0] voqs,
                                                  input logic [VoqWidth-1:0] v);
    logic [Links-1:0] hits;
    for (int r = 0; r < Links; r++) hits[r] = (voqs[r] == v);
    return hits;
  endfunction

  // counters in range
  for (genvar v = 0; v < Queues; v++) begin : g_voq
    a_occupancy_range :
    assert property (occupancy_count[v] <= OccupancyWidth'(ImCellCapacity));
    a_inflight_range :
    assert property (inflight_count[v] <= InflightWidth'(MaxInflight));
    a_inflight_within_occupancy :
    assert property (OccupancyWidth'(inflight_count[v]) <= occupancy_count[v]);
    a_credit_range :
    assert property (credit_count[v] <= CreditWidth'(OmCellsPerPair));

    // changes only where the schedule allows them
    a_reserve_in_last_cycle :
    assert property ((reserve_now[v] | open_now[v] | lost_now[v]) |-> slot_cycle == LastCycle);
    a_dispatch_in_cycle_zero :
    assert property (dispatch_now[v] |-> slot_cycle == SlotCycleWidth'(0));

    // no dispatch beyond occupancy, no counter wrap
    a_dispatch_holds_cell :
    assert property (dispatch_now[v] |-> occupancy_count[v] != '0 && inflight_count[v] != '0);
    a_lost_was_inflight :
    assert property (lost_now[v] |-> inflight_count[v] != '0);
    a_reserve_has_credit :
    assert property ((reserve_now[v] | open_now[v]) |->
        (int'(credit_count[v]) + int'(arrival_count[v]) + int'(lost_now[v]) >=
         int'(reserve_now[v]) + int'(open_now[v])));

    // matcher agreement in cycle 7
    a_matched_consistent :
    assert property (slot_cycle == LastCycle |-> voq_matched[v] == (|(match_valid & match_hits(
        match_voq, v
    ))));
    a_matched_eligible :
    assert property (slot_cycle == LastCycle && voq_matched[v] |-> eligible[v]);

    // the sample moves only at the slot boundary
    a_sample_stable :
    assert property (slot_cycle != LastCycle |=> $stable(eligible[v]));

    c_dispatch :
    cover property (dispatch_now[v]);
  end

  // resync freeze
  logic [Queues-1:0] frozen_at_slot_start;

  always_ff @(posedge clk) begin
    if (rst) frozen_at_slot_start <= '0;
    else if (slot_cycle == SlotCycleWidth'(0)) frozen_at_slot_start <= voq_frozen;
  end

  for (genvar v = 0; v < Queues; v++) begin : g_freeze
    a_frozen_not_sampled :
    assert property (eligible[v] |-> !voq_frozen[v]);
    a_frozen_no_open_grant :
    assert property (open_now[v] |-> !voq_frozen[v] && !frozen_at_slot_start[v]);
    a_frozen_no_match :
    assert property (reserve_now[v] |-> !voq_frozen[v]);
    a_reply_only_when_frozen :
    assert property (reply_apply[v] |-> voq_frozen[v]);
    a_reply_meets_no_change :
    assert property (reply_apply[v] |->
        !(reserve_now[v] | open_now[v] | lost_now[v]) && arrival_count[v] == '0);
    a_frozen_credits_ignored :
    assert property (voq_frozen[v] && $past(voq_frozen[v]) |-> arrival_count[v] == '0);
    a_timeout_when_frozen :
    assert property (timeout_expired[v] |-> voq_frozen[v] && slot_cycle == SlotCycleWidth'(0));
    // a change seen in the last slot restarted the count, and its freeze is still to come
    a_no_timeout_behind_change :
    assert property (timeout_expired[v] |-> !freeze_next[v]);

    c_freeze :
    cover property ($rose(voq_frozen[v]));
    c_reply :
    cover property (reply_apply[v]);
    c_timeout :
    cover property (timeout_expired[v]);
  end

  // masked links change only at the slot boundary
  a_link_enable_stable :
  assert property (slot_cycle != LastCycle |=> $stable(link_enable));

  // one link per matched VOQ
  for (genvar r = 0; r < Links; r++) begin : g_link
    for (genvar other = r + 1; other < Links; other++) begin : g_other
      a_match_unique :
      assert property (slot_cycle == LastCycle && match_valid[r] && match_valid[other] |->
          match_voq[r] != match_voq[other]);
    end

    // message cycles
    a_request_cycle :
    assert property (request_message[r] != '0 |-> slot_cycle == SlotCycleWidth'(RequestCycle));
    a_grant_cycle :
    assert property (grant_message[r].valid |-> slot_cycle == SlotCycleWidth'(GrantCycle));
    a_accept_cycle :
    assert property (accept_message[r] != '0 |-> slot_cycle == SlotCycleWidth'(AcceptCycle));
    a_grant_ok_cycle :
    assert property (grant_ok[r] |-> slot_cycle == LastCycle);
    a_dispatch_cycle :
    assert property (dispatch_request[r] |-> slot_cycle == SlotCycleWidth'(r));

    // even parity
    a_request_parity :
    assert property (request_parity(request_message[r]) == request_message[r].parity);
    a_accept_parity :
    assert property (accept_parity(accept_message[r]) == accept_message[r].parity);

    c_open_accept :
    cover property (accept_message[r].valid && accept_message[r].open);
  end

  for (genvar j = 0; j < Modules; j++) begin : g_notice
    a_notice_cycle :
    assert property ({notice_valid[j], notice_port[j], notice_parity[j]} != '0 |->
        slot_cycle == SlotCycleWidth'(0));
    a_notice_parity :
    assert property (^{notice_valid[j], notice_port[j], notice_parity[j]} == 1'b0);
  end

  // a VOQ is read at most once per data slot
  logic [(1 << VoqWidth)-1:0] read_this_slot;

  always_ff @(posedge clk) begin
    if (rst || slot_cycle == LastCycle) read_this_slot <= '0;
    else begin
      for (int r = 0; r < Links; r++) begin
        if (dispatch_request[r]) read_this_slot[dispatch_queue[r]] <= 1'b1;
      end
    end
  end

  for (genvar r = 0; r < Links; r++) begin : g_read
    a_dispatch_once :
    assert property (dispatch_request[r] |-> int'(dispatch_queue[r]) < Queues &&
        !read_this_slot[dispatch_queue[r]]);
  end

  // a read takes a cell that was admitted to its VOQ and not read yet
  int admitted_unread[Queues];

  always_ff @(posedge clk) begin
    for (int v = 0; v < Queues; v++) begin
      if (rst) begin
        admitted_unread[v] <= 0;
      end else begin
        automatic int count = admitted_unread[v];
        for (int h = 0; h < Ports; h++) begin
          if (admit_valid[h] && int'(admit_voq[h]) == v) count++;
        end
        for (int r = 0; r < Links; r++) begin
          if (dispatch_request[r] && int'(dispatch_queue[r]) == v) count--;
        end
        admitted_unread[v] <= count;
      end
    end
  end

  for (genvar r = 0; r < Links; r++) begin : g_read_cell
    a_read_has_cell :
    assert property (dispatch_request[r] && int'(dispatch_queue[r]) < Queues |->
        admitted_unread[QueueIndexWidth'(dispatch_queue[r])] > 0);
  end

  // events
  a_event_code :
  assert property (event_valid |-> event_code inside {EvGrantParity, EvCreditParity,
                                                     EvResyncTimeout, EvWatchdog});

  // indirect answer two cycles after an addressed request
  logic addressed;

  assign addressed = req_valid && req_target[7:4] == IndVoq && req_target[3:0] == 4'(module_index);

  a_answer_time :
  assert property (addressed |-> ##2 rsp_valid);
  a_answer_cause :
  assert property (rsp_valid |-> $past(addressed, 2));
  a_answer_idle :
  assert property (!rsp_valid |-> !rsp_error && rsp_rdata == '0);

endmodule

bind akm_voq_manager akm_voq_manager_checker #(
    .Modules       (Modules),
    .Ports         (Ports),
    .Links         (Links),
    .OccupancyWidth(OccupancyWidth),
    .InflightWidth (InflightWidth)
) u_voq_manager_checker (
    .clk             (clk),
    .rst             (rst),
    .module_index    (module_index),
    .slot_cycle      (slot_cycle),
    .occupancy_count (occupancy_count),
    .inflight_count  (inflight_count),
    .credit_count    (credit_count),
    .arrival_count   (arrival_count),
    .eligible        (eligible),
    .lost_now        (lost_now),
    .open_now        (open_now),
    .reserve_now     (reserve_now),
    .dispatch_now    (dispatch_now),
    .link_enable     (link_enable),
    .voq_frozen      (voq_frozen),
    .reply_apply     (reply_apply),
    .timeout_expired (timeout_expired),
    .freeze_next     (freeze_next),
    .match_valid     (match.match_valid),
    .match_voq       (match.match_voq),
    .voq_matched     (match.voq_matched),
    .grant_ok        (match.grant_ok),
    .request_message (request_message),
    .grant_message   (grant_message),
    .accept_message  (accept_message),
    .admit_valid     (admit_valid),
    .admit_voq       (admit_voq),
    .dispatch_request(dispatch_request),
    .dispatch_queue  (dispatch_queue),
    .notice_valid    (notice_valid),
    .notice_port     (notice_port),
    .notice_parity   (notice_parity),
    .event_valid     (events.valid),
    .event_code      (events.event_info.code),
    .req_valid       (regs.req_valid),
    .req_target      (regs.req_addr[15:8]),
    .rsp_valid       (regs.rsp_valid),
    .rsp_error       (regs.rsp_error),
    .rsp_rdata       (regs.rsp_rdata)
);
