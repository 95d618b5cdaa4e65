module akm_dispatch_matcher_checker
  import akm_pkg::*;
#(
    parameter  int Modules          = 8,
    parameter  int Ports            = 8,
    parameter  int Links            = 8,
    parameter  int Scheme           = 0,
    localparam int Queues           = Modules * Ports,
    localparam int QueueIndexWidth  = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int LinkIndexWidth   = (Links > 1) ? $clog2(Links) : 1,
    localparam int GroupIndexWidth  = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam bit MasterSlave      = (Scheme == int'(SchemeCmsd)),
    localparam int LinkPointerWidth = MasterSlave ? GroupIndexWidth : QueueIndexWidth
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    input logic [SlotCycleWidth-1:0] slot_cycle,
    input logic                      phase1_set,

    input logic [Queues-1:0]               eligible,
    input logic [ Links-1:0]               link_enable,
    input logic [ Links-1:0]               match_valid,
    input logic [ Links-1:0][VoqWidth-1:0] match_voq,
    input logic [Queues-1:0]               voq_matched,
    input logic [ Links-1:0]               grant_ok,
    input logic [ Links-1:0][VoqWidth-1:0] grant_voq,

    input logic sched_enable,

    input logic                    req_valid,
    input logic                    req_write,
    input logic [IndAddrWidth-1:0] req_addr,
    input logic [IndDataWidth-1:0] req_wdata,
    input logic                    rsp_valid,
    input logic [IndDataWidth-1:0] rsp_rdata,
    input logic                    rsp_error,

    input logic [Links-1:0][LinkPointerWidth-1:0] link_pointer,
    input logic [Queues-1:0][LinkIndexWidth-1:0] voq_pointer,
    input logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_pointer,
    input logic [Links-1:0][LinkPointerWidth-1:0] link_standby,
    input logic [Queues-1:0][LinkIndexWidth-1:0] voq_standby,
    input logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_standby,

    input logic [ Links-1:0]                      grant_valid,
    input logic [ Links-1:0][QueueIndexWidth-1:0] grant_index,
    input logic [Queues-1:0][          Links-1:0] voq_grant,
    input logic [Queues-1:0][          Links-1:0] accept
);

  localparam logic [SlotCycleWidth-1:0] LastCycle = SlotCycleWidth'(LastSlotCycle);
  localparam int LinkPointerRange = MasterSlave ? Modules : Queues;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // The matcher decodes its index in register addresses only, where an index past the module
  // count is harmless, so only stability is asserted.
  a_index_stable :
  assert property (!rst ##1 !rst |-> $stable(module_index));

  // request pipeline of the indirect access
  typedef struct packed {
    logic                    valid;
    logic                    write;
    logic                    set;
    logic [1:0]              kind;
    logic [5:0]              index;
    logic [IndDataWidth-1:0] data;
  } access_t;

  access_t request_now;
  access_t request_first;
  access_t request_second;
  logic    addressed;

  assign addressed = req_valid && req_addr[15:12] == IndMatcher
      && req_addr[10:8] == 3'(module_index);

  always_comb begin
    request_now.valid = addressed;
    request_now.write = req_write;
    request_now.set   = req_addr[11];
    request_now.kind  = req_addr[7:6];
    request_now.index = req_addr[5:0];
    request_now.data  = req_wdata;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      request_first  <= '0;
      request_second <= '0;
    end else begin
      request_first  <= request_now;
      request_second <= request_first;
    end
  end

  // drain rule: two complete slots with the scheduler off
  int   clean_slots;
  logic slot_clean;
  logic drained_at_first;
  logic drained_at_second;

  always_ff @(posedge clk) begin
    if (rst) begin
      clean_slots <= 0;
      slot_clean  <= 1'b0;
    end else if (slot_cycle == LastCycle) begin
      clean_slots <= (slot_clean && !sched_enable) ? clean_slots + 1 : 0;
      slot_clean  <= 1'b1;
    end else if (sched_enable) begin
      clean_slots <= 0;
      slot_clean  <= 1'b0;
    end
  end

  assign drained_at_first = clean_slots >= 2 && !sched_enable;

  always_ff @(posedge clk) begin
    if (rst) drained_at_second <= 1'b0;
    else drained_at_second <= drained_at_first;
  end

  function automatic logic index_in_range(input logic [1:0] kind, input logic [5:0] index);
    case (kind)
      2'd0: return int'(index) < Links;
      2'd1: return int'(index) < Queues;
      2'd2: return MasterSlave && int'(index[5:3]) < Modules && int'(index[2:0]) < Links;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic value_in_range(input logic [1:0] kind,
                                          input logic [IndDataWidth-1:0] data);
    case (kind)
      2'd0: return data < IndDataWidth'(LinkPointerRange);
      2'd1: return data < IndDataWidth'(Links);
      2'd2: return data < IndDataWidth'(Ports);
      default: return 1'b0;
    endcase
  endfunction

  logic second_index_ok;
  logic second_value_ok;

  assign second_index_ok = index_in_range(request_second.kind, request_second.index);
  assign second_value_ok = value_in_range(request_second.kind, request_second.data);

  logic write_taken;

  assign write_taken = rsp_valid && request_second.write && !rsp_error;

  // answer timing and outcome
  a_answer_time :
  assert property (addressed |-> ##2 rsp_valid);
  a_answer_cause :
  assert property (rsp_valid |-> request_second.valid);
  a_answer_idle :
  assert property (!rsp_valid |-> !rsp_error && rsp_rdata == '0);
  a_answer_index_error :
  assert property (rsp_valid && !second_index_ok |-> rsp_error);
  a_write_refused_early :
  assert property (rsp_valid && request_second.write && !drained_at_second |-> rsp_error);
  a_write_taken_when_legal :
  assert property (rsp_valid && request_second.write && drained_at_second
      && second_index_ok && second_value_ok |-> !rsp_error);
  a_write_value_error :
  assert property (rsp_valid && request_second.write && !second_value_ok |-> rsp_error);
  a_read_taken :
  assert property (rsp_valid && !request_second.write && second_index_ok |-> !rsp_error);
  a_write_no_data :
  assert property (rsp_valid && request_second.write |-> rsp_rdata == '0);

  // the VOQ manager reports no grant once the matcher is drained
  a_no_grant_when_drained :
  assert property (drained_at_first |-> grant_ok == '0);

  // pointer sets by number, from the active and standby registers
  typedef logic [Links-1:0][LinkPointerWidth-1:0] link_set_t;
  typedef logic [Queues-1:0][LinkIndexWidth-1:0] voq_set_t;
  typedef logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_set_t;

  link_set_t  [1:0] link_set;
  voq_set_t   [1:0] voq_set;
  slave_set_t [1:0] slave_set;

  always_comb begin
    link_set[phase1_set]   = link_pointer;
    link_set[!phase1_set]  = link_standby;
    voq_set[phase1_set]    = voq_pointer;
    voq_set[!phase1_set]   = voq_standby;
    slave_set[phase1_set]  = slave_pointer;
    slave_set[!phase1_set] = slave_standby;
  end

  // phase 1 of slot s reads set s mod 2
  logic slot_parity;

  always_ff @(posedge clk) begin
    if (rst) slot_parity <= 1'b0;
    else if (slot_cycle == LastCycle) slot_parity <= !slot_parity;
  end

  a_phase1_set :
  assert property (phase1_set == slot_parity);

  // pointers in range
  for (genvar set = 0; set < 2; set++) begin : g_set_range
    for (genvar r = 0; r < Links; r++) begin : g_link_range
      a_link_pointer_range :
      assert property (int'(link_set[set][r]) < LinkPointerRange);
    end

    for (genvar v = 0; v < Queues; v++) begin : g_voq_range
      a_voq_pointer_range :
      assert property (int'(voq_set[set][v]) < Links);
    end

    for (genvar j = 0; j < Modules; j++) begin : g_slave_range
      for (genvar r = 0; r < Links; r++) begin : g_link
        a_slave_pointer_range :
        assert property (MasterSlave ? int'(slave_set[set][j][r]) < Ports
            : slave_set[set][j][r] == '0);
      end
    end
  end

  // pointer moves: the grants of the matching in phase 2 move its own set at the boundary, a
  // taken write moves the pointer it names, and nothing else moves
  link_set_t  [1:0] link_expected;
  voq_set_t   [1:0] voq_expected;
  slave_set_t [1:0] slave_expected;
  logic             started;

  always_ff @(posedge clk) begin
    if (rst) begin
      started        <= 1'b0;
      link_expected  <= '0;
      voq_expected   <= '0;
      slave_expected <= '0;
    end else begin
      started        <= 1'b1;
      link_expected  <= link_set;
      voq_expected   <= voq_set;
      slave_expected <= slave_set;
      if (slot_cycle == LastCycle) begin
        for (int r = 0; r < Links; r++) begin
          if (grant_ok[r]) begin
            automatic int v = int'(grant_voq[r]);
            automatic int j = v % Modules;
            automatic int h = v / Modules;
            automatic int set = int'(!slot_parity);
            if (MasterSlave) begin
              link_expected[set][r]     <= LinkPointerWidth'((j + 1) % Modules);
              slave_expected[set][j][r] <= MemberIndexWidth'((h + 1) % Ports);
            end else begin
              link_expected[set][r] <= LinkPointerWidth'((v + 1) % Queues);
            end
            voq_expected[set][v] <= LinkIndexWidth'((r + 1) % Links);
          end
        end
      end
    end
  end

  link_set_t  [1:0] link_written;
  voq_set_t   [1:0] voq_written;
  slave_set_t [1:0] slave_written;

  always_comb begin
    link_written  = link_expected;
    voq_written   = voq_expected;
    slave_written = slave_expected;
    if (write_taken) begin
      case (request_second.kind)
        2'd0: begin
          link_written[request_second.set][request_second.index] =
              LinkPointerWidth'(request_second.data);
        end
        2'd1: begin
          voq_written[request_second.set][request_second.index] =
              LinkIndexWidth'(request_second.data);
        end
        2'd2: begin
          slave_written[request_second.set][request_second.index[5:3]][request_second.index[2:0]] =
              MemberIndexWidth'(request_second.data);
        end
        default: ;
      endcase
    end
  end

  a_write_when_drained :
  assert property (write_taken |-> drained_at_second);
  a_link_pointer_moves :
  assert property (started |-> link_set == link_written);
  a_voq_pointer_moves :
  assert property (started |-> voq_set == voq_written);
  a_slave_pointer_moves :
  assert property (started |-> slave_set == slave_written);

  // A set holds through every edge but the one that ends phase 2 of its own matching, unless a
  // pointer write to it is taken.
  for (genvar set = 0; set < 2; set++) begin : g_set_holds
    a_idle_set_holds :
    assert property ((slot_cycle != LastCycle || slot_parity == 1'(set)) ##1
        !(write_taken && request_second.set == 1'(set))
        |-> $stable(
        link_set[set]
    ) && $stable(
        voq_set[set]
    ) && $stable(
        slave_set[set]
    ));
  end

  // read data is the named pointer of the named set one cycle after the request
  logic [IndDataWidth-1:0] read_expected;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_expected <= '0;
    end else begin
      read_expected <= '0;
      if (index_in_range(request_first.kind, request_first.index)) begin
        case (request_first.kind)
          2'd0: read_expected <= IndDataWidth'(link_set[request_first.set][request_first.index]);
          2'd1: read_expected <= IndDataWidth'(voq_set[request_first.set][request_first.index]);
          2'd2: begin
            read_expected <= IndDataWidth'(
                slave_set[request_first.set][request_first.index[5:3]][request_first.index[2:0]]);
          end
          default: ;
        endcase
      end
    end
  end

  a_read_value :
  assert property (rsp_valid && !request_second.write && second_index_ok |->
      rsp_rdata == read_expected);

  // the first grant and accept of a slot follow the pointers of its set
  logic [Links-1:0] first_grant_valid;
  logic [Links-1:0][QueueIndexWidth-1:0] first_grant_index;
  logic [Queues-1:0][Links-1:0] first_accept;

  always_comb begin
    int group;
    int member;
    int candidate;

    first_grant_valid = '0;
    first_grant_index = '0;
    for (int r = 0; r < Links; r++) begin
      if (MasterSlave) begin
        group = -1;
        for (int step = 0; step < Modules; step++) begin
          candidate = (int'(link_pointer[r]) + step) % Modules;
          for (int h = 0; h < Ports; h++) begin
            if (group < 0 && eligible[h*Modules+candidate]) group = candidate;
          end
        end
        if (group >= 0 && link_enable[r]) begin
          member = -1;
          for (int step = 0; step < Ports; step++) begin
            candidate = (int'(slave_pointer[group][r]) + step) % Ports;
            if (member < 0 && eligible[candidate*Modules+group]) member = candidate;
          end
          first_grant_valid[r] = 1'b1;
          first_grant_index[r] = QueueIndexWidth'(member * Modules + group);
        end
      end else begin
        for (int step = 0; step < Queues; step++) begin
          candidate = (int'(link_pointer[r]) + step) % Queues;
          if (!first_grant_valid[r] && link_enable[r] && eligible[candidate]) begin
            first_grant_valid[r] = 1'b1;
            first_grant_index[r] = QueueIndexWidth'(candidate);
          end
        end
      end
    end
  end

  always_comb begin
    int candidate;

    first_accept = '0;
    for (int v = 0; v < Queues; v++) begin
      for (int step = 0; step < Links; step++) begin
        candidate = (int'(voq_pointer[v]) + step) % Links;
        if (first_accept[v] == '0 && voq_grant[v][candidate]) first_accept[v][candidate] = 1'b1;
      end
    end
  end

  for (genvar r = 0; r < Links; r++) begin : g_first_grant
    a_first_grant :
    assert property (slot_cycle == '0 |-> grant_valid[r] == first_grant_valid[r]
        && (!first_grant_valid[r] || grant_index[r] == first_grant_index[r]));
  end

  a_first_accept :
  assert property (slot_cycle == SlotCycleWidth'(1) |-> accept == first_accept);

  // Progress. While a VOQ is eligible at every phase 1 of one parity and is not matched, each
  // matching of that parity that has any request of the IM granted moves a link pointer closer
  // to it, so at most ParityBound such matchings pass. With every request granted it is matched
  // within RunBound + 1 matchings. Link masking, pointer writes, a grant that answers no
  // phase-1 match of its link and reset restart the counts.
  localparam int ParityBound = Links * (Queues - 2) + 1;
  localparam int RunBound = 2 * ParityBound;

  logic [Queues-1:0] waiting;
  logic [Queues-1:0] matched_last;
  logic [Queues-1:0] missed;
  logic [Links-1:0] match_last;
  logic [Links-1:0][VoqWidth-1:0] match_voq_last;
  logic grants_answer_matches;
  logic any_granted;
  logic all_granted;
  logic links_steady;
  logic progress_restart;
  int parity_count[2][Queues];
  int run_count[Queues];

  always_comb begin
    grants_answer_matches = 1'b1;
    for (int r = 0; r < Links; r++) begin
      if (grant_ok[r] && !(match_last[r] && grant_voq[r] == match_voq_last[r])) begin
        grants_answer_matches = 1'b0;
      end
    end
  end

  assign missed           = waiting & ~matched_last;
  assign any_granted      = (grant_ok != '0);
  assign all_granted      = (grant_ok == match_last);
  assign progress_restart = !links_steady || link_enable != '1 || !grants_answer_matches;

  always_ff @(posedge clk) begin
    if (rst || write_taken) begin
      waiting        <= '0;
      matched_last   <= '0;
      match_last     <= '0;
      match_voq_last <= '0;
      links_steady   <= 1'b0;
      for (int v = 0; v < Queues; v++) begin
        parity_count[0][v] <= 0;
        parity_count[1][v] <= 0;
        run_count[v]       <= 0;
      end
    end else if (slot_cycle == LastCycle) begin
      waiting        <= eligible;
      matched_last   <= voq_matched;
      match_last     <= match_valid;
      match_voq_last <= match_voq;
      links_steady   <= (link_enable == '1);
      for (int v = 0; v < Queues; v++) begin
        if (progress_restart) begin
          parity_count[0][v] <= 0;
          parity_count[1][v] <= 0;
        end else if (!missed[v]) begin
          parity_count[!slot_parity][v] <= 0;
        end else if (any_granted) begin
          parity_count[!slot_parity][v] <= parity_count[!slot_parity][v] + 1;
        end

        if (progress_restart || !missed[v] || !all_granted) run_count[v] <= 0;
        else run_count[v] <= run_count[v] + 1;
      end
    end
  end

  for (genvar v = 0; v < Queues; v++) begin : g_progress
    for (genvar set = 0; set < 2; set++) begin : g_set
      a_progress_parity :
      assert property (parity_count[set][v] <= ParityBound);
    end

    a_progress :
    assert property (run_count[v] <= RunBound);
  end

  c_progress_miss :
  cover property (run_count[0] >= 2);

  // reported grants name distinct VOQs inside the IM
  for (genvar r = 0; r < Links; r++) begin : g_grant
    a_grant_voq_range :
    assert property (slot_cycle == LastCycle && grant_ok[r] |-> int'(grant_voq[r]) < Queues);
    for (genvar other = r + 1; other < Links; other++) begin : g_other
      a_grant_voq_distinct :
      assert property (slot_cycle == LastCycle && grant_ok[r] && grant_ok[other] |->
          grant_voq[r] != grant_voq[other]);
    end
  end

  // the slot sample and the link mask hold through the slot
  a_eligible_stable :
  assert property (slot_cycle != LastCycle |=> $stable(eligible));
  a_link_enable_stable :
  assert property (slot_cycle != LastCycle |=> $stable(link_enable));

  // final matching in cycle 7
  for (genvar r = 0; r < Links; r++) begin : g_match
    a_match_enabled_link :
    assert property (slot_cycle == LastCycle && match_valid[r] |-> link_enable[r]);
    a_match_eligible_voq :
    assert property (slot_cycle == LastCycle && match_valid[r] |->
        int'(match_voq[r]) < Queues && eligible[QueueIndexWidth'(match_voq[r])]
        && voq_matched[QueueIndexWidth'(match_voq[r])]);
    for (genvar other = r + 1; other < Links; other++) begin : g_other
      a_match_one_link_per_voq :
      assert property (slot_cycle == LastCycle && match_valid[r] && match_valid[other] |->
          match_voq[r] != match_voq[other]);
    end

    c_match :
    cover property (slot_cycle == LastCycle && match_valid[r]);
  end

  a_match_counts_agree :
  assert property (slot_cycle == LastCycle |-> $countones(voq_matched) == $countones(match_valid));

  c_full_match :
  cover property (slot_cycle == LastCycle && match_valid == link_enable && link_enable != '0);
  c_write_taken :
  cover property (write_taken);
  c_write_at_boundary :
  cover property (write_taken && $past(slot_cycle) == LastCycle);
  c_grant_both_sets :
  cover property (grant_ok != '0 ##8 grant_ok != '0);
  c_write_refused :
  cover property (rsp_valid && request_second.write && rsp_error);

endmodule

bind akm_dispatch_matcher akm_dispatch_matcher_checker #(
    .Modules(Modules),
    .Ports  (Ports),
    .Links  (Links),
    .Scheme (Scheme)
) u_dispatch_matcher_checker (
    .clk          (clk),
    .rst          (rst),
    .module_index (module_index),
    .slot_cycle   (slot_cycle),
    .phase1_set   (phase1_set),
    .eligible     (match.eligible),
    .link_enable  (match.link_enable),
    .match_valid  (match.match_valid),
    .match_voq    (match.match_voq),
    .voq_matched  (match.voq_matched),
    .grant_ok     (match.grant_ok),
    .grant_voq    (match.grant_voq),
    .sched_enable (control.ctrl.sched_enable),
    .req_valid    (regs.req_valid),
    .req_write    (regs.req_write),
    .req_addr     (regs.req_addr),
    .req_wdata    (regs.req_wdata),
    .rsp_valid    (regs.rsp_valid),
    .rsp_rdata    (regs.rsp_rdata),
    .rsp_error    (regs.rsp_error),
    .link_pointer (link_pointer),
    .voq_pointer  (voq_pointer),
    .slave_pointer(slave_pointer),
    .link_standby (u_pointers.link_standby),
    .voq_standby  (u_pointers.voq_standby),
    .slave_standby(u_pointers.slave_standby),
    .grant_valid  (grant_valid),
    .grant_index  (grant_index),
    .voq_grant    (voq_grant_q),
    .accept       (accept)
);
