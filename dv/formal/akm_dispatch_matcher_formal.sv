module akm_dispatch_matcher_formal
  import akm_pkg::*;
#(
    parameter  int Modules          = 2,
    parameter  int Ports            = 2,
    parameter  int Links            = 2,
    parameter  int Scheme           = 0,
    parameter  bit Progress         = 1'b0,
    localparam int Queues           = Modules * Ports,
    localparam int QueueIndexWidth  = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int LinkIndexWidth   = (Links > 1) ? $clog2(Links) : 1,
    localparam int GroupIndexWidth  = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam bit MasterSlave      = (Scheme == int'(SchemeCmsd)),
    localparam int LinkPointerWidth = MasterSlave ? GroupIndexWidth : QueueIndexWidth
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [         Queues-1:0]               eligible,
    input logic [          Links-1:0]               link_enable,
    input logic [ IterationWidth-1:0]               iterations_minus_one,
    input logic [          Links-1:0]               grant_ok,
    input logic [          Links-1:0][VoqWidth-1:0] grant_voq,
    input logic                                     sched_enable,
    input logic                                     req_valid,
    input logic                                     req_write,
    input logic [   IndAddrWidth-1:0]               req_addr,
    input logic [   IndDataWidth-1:0]               req_wdata,
    input logic [QueueIndexWidth-1:0]               watched_voq
);

  // A VOQ that stays eligible misses at most Links * (Queues - 2) + 1 slots of each parity.
  localparam int MissBound = 2 * (Links * (Queues - 2) + 1);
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
      .Modules    (Modules),
      .Ports      (Ports),
      .Links      (Links),
      .ModuleIndex(0),
      .Scheme     (Scheme)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .match  (match),
      .control(control),
      .regs   (regs)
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

  // progress of the watched VOQ
  logic [Links-1:0] match_last;
  logic [Links-1:0][VoqWidth-1:0] match_voq_last;
  logic watched_match;
  logic watched_steady;
  logic [MissWidth-1:0] miss_count;

  always_comb begin
    watched_match = 1'b0;
    for (int link = 0; link < Links; link++) begin
      if (match.match_valid[link] && match.match_voq[link] == VoqWidth'(watched_voq)) begin
        watched_match = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      match_last     <= '0;
      match_voq_last <= '0;
      watched_steady <= 1'b1;
      miss_count     <= '0;
    end else begin
      if (boundary) begin
        match_last     <= match.match_valid;
        match_voq_last <= match.match_voq;
      end

      if (boundary) watched_steady <= 1'b1;
      else if (!eligible[watched_voq]) watched_steady <= 1'b0;

      if (boundary) begin
        if (watched_match || !watched_steady || !eligible[watched_voq]) miss_count <= '0;
        else miss_count <= miss_count + 1'b1;
      end
    end
  end

  if (Progress) begin : gen_progress
    // Every phase-1 match is granted in phase 2, no CM is masked and no pointer is written.
    always_comb begin
      if (reset_seen) begin
        assume (!rst);
        assume (!req_valid);
        assume (link_enable == '1);
        assume (grant_ok == match_last);
        for (int link = 0; link < Links; link++) begin
          if (match_last[link]) assume (grant_voq[link] == match_voq_last[link]);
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
        cover (miss_count == MissWidth'(MissBound));
      end else begin
        cover (dut.u_pointers.write_accept && boundary);
        cover (dut.u_pointers.write_accept && !dut.u_pointers.write_active && grant_ok != '0);
      end
    end
  end

endmodule
