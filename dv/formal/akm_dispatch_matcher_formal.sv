module akm_dispatch_matcher_formal
  import akm_pkg::*;
#(
    parameter  int Modules          = 2,
    parameter  int Ports            = 2,
    parameter  int Links            = 2,
    parameter  int Scheme           = 0,
    parameter  bit Progress         = 1'b0,
    parameter  int MissBound        = 2 * (2 * Links * (Ports * Modules - 1) + Links * Modules),
    localparam int Queues           = Modules * Ports,
    localparam int QueueIndexWidth  = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int LinkIndexWidth   = (Links > 1) ? $clog2(Links) : 1,
    localparam int GroupIndexWidth  = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam bit MasterSlave      = (Scheme == int'(SchemeCmsd)),
    localparam int LinkPointerWidth = MasterSlave ? GroupIndexWidth : QueueIndexWidth
) (
    input logic                                                          clk,
    input logic                                                          rst,
    input logic [         Queues-1:0]                                    eligible,
    input logic [          Links-1:0]                                    link_enable,
    input logic [ IterationWidth-1:0]                                    iterations_minus_one,
    input logic [          Links-1:0]                                    grant_ok,
    input logic [          Links-1:0][VoqWidth-1:0]                      grant_voq,
    input logic                                                          sched_enable,
    input logic                                                          req_valid,
    input logic                                                          req_write,
    input logic [   IndAddrWidth-1:0]                                    req_addr,
    input logic [   IndDataWidth-1:0]                                    req_wdata,
    input logic [QueueIndexWidth-1:0]                                    watched_voq,
    input logic [          Links-1:0][ Modules-1:0]                      rival_valid,
    input logic [          Links-1:0][ Modules-1:0][GroupIndexWidth-1:0] rival_output
);

  localparam int MissWidth = $clog2(MissBound + 2);

  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match ();
  akm_ctrl_if control ();
  akm_reg_if regs ();

  assign match.eligible             = eligible;
  assign match.link_enable          = link_enable;
  assign match.iterations_minus_one = iterations_minus_one;
  assign match.grant_ok             = grant_ok;
  assign match.grant_voq            = grant_voq;

  always_comb begin
    control.ctrl              = '0;
    control.ctrl.sched_enable = sched_enable;
  end

  assign regs.req_valid = req_valid;
  assign regs.req_write = req_write;
  assign regs.req_addr  = req_addr;
  assign regs.req_wdata = req_wdata;

  akm_dispatch_matcher #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .module_index('0),
      .match       (match),
      .control     (control),
      .regs        (regs)
  );

  // start from reset
  logic reset_seen = 1'b0;
  logic [QueueIndexWidth-1:0] watched_start;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    watched_start <= watched_voq;
  end

  always_comb begin
    if (!reset_seen)
      assume (rst);
      else assume (watched_voq == watched_start);
  end

  // own slot count
  logic [SlotCycleWidth-1:0] cycle;
  logic parity;
  logic boundary;

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle  <= '0;
      parity <= 1'b0;
    end else begin
      cycle <= cycle + 1'b1;
      if (boundary) parity <= !parity;
    end
  end

  assign boundary = (cycle == SlotCycleWidth'(LastSlotCycle));

  // phase 2 grants name a VOQ of this module, one link each
  always_comb begin
    for (int link = 0; link < Links; link++) begin
      if (grant_ok[link]) assume (int'(grant_voq[link]) < Queues);
      for (int other = link + 1; other < Links; other++) begin
        if (grant_ok[link] && grant_ok[other]) assume (grant_voq[link] != grant_voq[other]);
      end
    end
  end

  // pointer request as the pointer store decodes it one cycle later
  logic                    access_set;
  logic [             1:0] access_kind;
  logic [             5:0] access_index;
  logic [IndDataWidth-1:0] access_data;

  always_ff @(posedge clk) begin
    access_set   <= req_addr[11];
    access_kind  <= req_addr[7:6];
    access_index <= req_addr[5:0];
    access_data  <= req_wdata;
  end

  // reference pointer sets, indexed by matching parity
  logic [1:0][Links-1:0][LinkPointerWidth-1:0] model_link;
  logic [1:0][Queues-1:0][LinkIndexWidth-1:0] model_voq;
  logic [1:0][Modules-1:0][Links-1:0][MemberIndexWidth-1:0] model_slave;

  always_ff @(posedge clk) begin
    if (rst) begin
      model_link  <= '0;
      model_voq   <= '0;
      model_slave <= '0;
    end else begin
      // the matching in phase 2 has the other parity than this slot
      if (boundary) begin
        for (int link = 0; link < Links; link++) begin
          if (grant_ok[link]) begin
            if (MasterSlave) begin
              model_link[!parity][link] <= LinkPointerWidth'((int'(grant_voq[link]) % Modules + 1)
                                                             % Modules);
              model_slave[!parity][int'(grant_voq[link])%Modules][link] <=
                  MemberIndexWidth'((int'(grant_voq[link]) / Modules + 1) % Ports);
            end else begin
              model_link[!parity][link] <= LinkPointerWidth'((int'(grant_voq[link]) + 1) % Queues);
            end
            model_voq[!parity][grant_voq[link]] <= LinkIndexWidth'((link + 1) % Links);
          end
        end
      end

      // an accepted write names its set and wins over a grant
      if (dut.u_pointers.write_accept) begin
        case (access_kind)
          2'd0: model_link[access_set][access_index] <= LinkPointerWidth'(access_data);
          2'd1: model_voq[access_set][access_index] <= LinkIndexWidth'(access_data);
          2'd2:
          model_slave[access_set][access_index[5:3]][access_index[2:0]] <=
                MemberIndexWidth'(access_data);
          default: ;
        endcase
      end
    end
  end

  // iteration-0 grant and accept from the set of this parity
  logic [Links-1:0] expected_valid;
  logic [Links-1:0][QueueIndexWidth-1:0] expected_index;
  logic [Queues-1:0][Links-1:0] expected_accept;

  always_comb begin
    int group;
    int member;
    int candidate;

    expected_valid = '0;
    expected_index = '0;
    for (int link = 0; link < Links; link++) begin
      if (MasterSlave) begin
        group = -1;
        for (int step = 0; step < Modules; step++) begin
          candidate = (int'(model_link[parity][link]) + step) % Modules;
          for (int entry = 0; entry < Ports; entry++) begin
            if (group < 0 && eligible[entry*Modules+candidate]) group = candidate;
          end
        end
        if (group >= 0 && link_enable[link]) begin
          member = -1;
          for (int step = 0; step < Ports; step++) begin
            candidate = (int'(model_slave[parity][group][link]) + step) % Ports;
            if (member < 0 && eligible[candidate*Modules+group]) member = candidate;
          end
          expected_valid[link] = 1'b1;
          expected_index[link] = QueueIndexWidth'(member * Modules + group);
        end
      end else begin
        for (int step = 0; step < Queues; step++) begin
          candidate = (int'(model_link[parity][link]) + step) % Queues;
          if (!expected_valid[link] && link_enable[link] && eligible[candidate]) begin
            expected_valid[link] = 1'b1;
            expected_index[link] = QueueIndexWidth'(candidate);
          end
        end
      end
    end
  end

  always_comb begin
    int candidate;

    expected_accept = '0;
    for (int voq = 0; voq < Queues; voq++) begin
      for (int step = 0; step < Links; step++) begin
        candidate = (int'(model_voq[parity][voq]) + step) % Links;
        if (expected_accept[voq] == '0 && dut.voq_grant_q[voq][candidate]) begin
          expected_accept[voq][candidate] = 1'b1;
        end
      end
    end
  end

  // sets by number as the pointer store holds them
  typedef logic [Links-1:0][LinkPointerWidth-1:0] link_set_t;
  typedef logic [Queues-1:0][LinkIndexWidth-1:0] voq_set_t;
  typedef logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_set_t;

  link_set_t  [1:0] held_link;
  voq_set_t   [1:0] held_voq;
  slave_set_t [1:0] held_slave;
  link_set_t  [1:0] held_link_last;
  voq_set_t   [1:0] held_voq_last;
  slave_set_t [1:0] held_slave_last;
  logic             boundary_last;
  logic             parity_last;
  logic             write_last;
  logic             write_set_last;
  logic       [1:0] write_kind_last;
  logic       [5:0] write_index_last;
  logic             history_valid;

  always_comb begin
    held_link[0]  = dut.phase1_set ? dut.u_pointers.link_standby : dut.link_pointer;
    held_link[1]  = dut.phase1_set ? dut.link_pointer : dut.u_pointers.link_standby;
    held_voq[0]   = dut.phase1_set ? dut.u_pointers.voq_standby : dut.voq_pointer;
    held_voq[1]   = dut.phase1_set ? dut.voq_pointer : dut.u_pointers.voq_standby;
    held_slave[0] = dut.phase1_set ? dut.u_pointers.slave_standby : dut.slave_pointer;
    held_slave[1] = dut.phase1_set ? dut.slave_pointer : dut.u_pointers.slave_standby;
  end

  always_ff @(posedge clk) begin
    held_link_last   <= held_link;
    held_voq_last    <= held_voq;
    held_slave_last  <= held_slave;
    boundary_last    <= boundary;
    parity_last      <= parity;
    write_last       <= dut.u_pointers.write_accept;
    write_set_last   <= access_set;
    write_kind_last  <= access_kind;
    write_index_last <= access_index;
    history_valid    <= reset_seen && !rst;
  end

  // A set changes only at the edge that ends phase 2 of its own matching, or by a pointer write
  // to it, which is the one path that may touch a set outside its own phase 2.
  always_comb begin
    link_set_t  link_allowed;
    voq_set_t   voq_allowed;
    slave_set_t slave_allowed;

    if (history_valid && !rst) begin
      for (int set = 0; set < 2; set++) begin
        link_allowed  = held_link_last[set];
        voq_allowed   = held_voq_last[set];
        slave_allowed = held_slave_last[set];
        if (write_last && write_set_last == set[0]) begin
          case (write_kind_last)
            2'd0: link_allowed[write_index_last] = held_link[set][write_index_last];
            2'd1: voq_allowed[write_index_last] = held_voq[set][write_index_last];
            2'd2:
            slave_allowed[write_index_last[5:3]][write_index_last[2:0]] =
                held_slave[set][write_index_last[5:3]][write_index_last[2:0]];
            default: ;
          endcase
        end
        if (!(boundary_last && set[0] == !parity_last)) begin
          assert (held_link[set] == link_allowed);
          assert (held_voq[set] == voq_allowed);
          assert (held_slave[set] == slave_allowed);
        end
      end
    end
  end

  // pointer-set separation
  always_comb begin
    if (reset_seen && !rst) begin
      assert (dut.slot_cycle == cycle && dut.slot_number[0] == parity);
      assert (dut.link_pointer == model_link[parity]);
      assert (dut.voq_pointer == model_voq[parity]);
      assert (dut.u_pointers.link_standby == model_link[!parity]);
      assert (dut.u_pointers.voq_standby == model_voq[!parity]);
      if (MasterSlave) begin
        assert (dut.slave_pointer == model_slave[parity]);
        assert (dut.u_pointers.slave_standby == model_slave[!parity]);
      end
      if (cycle == '0) begin
        assert (dut.grant_valid == expected_valid);
        for (int link = 0; link < Links; link++) begin
          if (expected_valid[link]) assert (dut.grant_index[link] == expected_index[link]);
        end
      end
      if (cycle == SlotCycleWidth'(1)) assert (dut.accept == expected_accept);
    end
  end

  // phase-2 model of the CM output arbiters LC(r,j), one round-robin pointer set per parity
  logic [1:0][Links-1:0][Modules-1:0][GroupIndexWidth-1:0] central_pointer;
  logic [Links-1:0][Modules-1:0] central_pick_valid;
  logic [Links-1:0][Modules-1:0][GroupIndexWidth-1:0] central_pick;
  logic [Links-1:0] central_grant;
  logic [Links-1:0] match_last;
  logic [Links-1:0][VoqWidth-1:0] match_voq_last;

  // this IM is IM 0 of every CM, the other IMs request freely
  always_comb begin
    logic [Modules-1:0] request;
    int candidate;

    central_pick_valid = '0;
    central_pick       = '0;
    central_grant      = '0;
    for (int link = 0; link < Links; link++) begin
      for (int target = 0; target < Modules; target++) begin
        request[0] = match_last[link] && (int'(match_voq_last[link]) % Modules == target);
        for (int im = 1; im < Modules; im++) begin
          request[im] = rival_valid[link][im] && (int'(rival_output[link][im]) == target);
        end
        for (int step = Modules - 1; step >= 0; step--) begin
          candidate = (int'(central_pointer[!parity][link][target]) + step) % Modules;
          if (request[candidate]) begin
            central_pick_valid[link][target] = 1'b1;
            central_pick[link][target] = GroupIndexWidth'(candidate);
          end
        end
        if (request[0] && central_pick[link][target] == '0) central_grant[link] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      match_last      <= '0;
      match_voq_last  <= '0;
      central_pointer <= '0;
    end else if (boundary) begin
      match_last     <= match.match_valid;
      match_voq_last <= match.match_voq;
      for (int link = 0; link < Links; link++) begin
        for (int target = 0; target < Modules; target++) begin
          if (central_pick_valid[link][target]) begin
            central_pointer[!parity][link][target] <=
                GroupIndexWidth'((int'(central_pick[link][target]) + 1) % Modules);
          end
        end
      end
    end
  end

  // progress of the watched VOQ, counted in matchings that leave it waiting
  logic watched_steady;
  logic watched_waiting;
  logic watched_dispatched;
  logic [MissWidth-1:0] miss_count;
  logic watched_lost;

  always_comb begin
    watched_dispatched = 1'b0;
    watched_lost = 1'b0;
    for (int link = 0; link < Links; link++) begin
      if (grant_ok[link] && grant_voq[link] == VoqWidth'(watched_voq)) watched_dispatched = 1'b1;
      if (match_last[link] && match_voq_last[link] == VoqWidth'(watched_voq) && !grant_ok[link]) begin
        watched_lost = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      watched_steady  <= 1'b1;
      watched_waiting <= 1'b0;
      miss_count      <= '0;
    end else begin
      if (boundary) watched_steady <= 1'b1;
      else if (!eligible[watched_voq]) watched_steady <= 1'b0;

      if (boundary) begin
        watched_waiting <= watched_steady && eligible[watched_voq];
        if (!watched_waiting || watched_dispatched) miss_count <= '0;
        else if (miss_count != '1) miss_count <= miss_count + 1'b1;
      end
    end
  end

  if (Progress) begin : gen_progress
    // Phase 2 follows the CM round robin against free requests of the other IMs. Reset is
    // applied once, no CM is masked and no pointer is written.
    always_comb begin
      if (reset_seen) begin
        assume (!rst);
        assume (!req_valid);
        assume (link_enable == '1);
        assume (grant_ok == central_grant);
        for (int link = 0; link < Links; link++) begin
          if (central_grant[link]) assume (grant_voq[link] == match_voq_last[link]);
        end
      end
    end

    always_comb begin
      if (reset_seen && !rst) assert (miss_count <= MissWidth'(MissBound));
    end
  end

  // reachability
  always_comb begin
    if (reset_seen && !rst) begin
      if (Progress) begin
        cover (boundary && watched_waiting && watched_lost);
        cover (boundary && watched_dispatched && miss_count >= MissWidth'(2));
      end else begin
        cover (dut.u_pointers.write_accept && boundary);
        cover (dut.u_pointers.write_accept && !dut.u_pointers.write_active && grant_ok != '0);
        cover (history_valid && boundary && held_link != held_link_last);
      end
    end
  end

endmodule
