module akm_dispatch_matcher_progress_formal
  import akm_pkg::*;
#(
    parameter  int Modules          = 2,
    parameter  int Ports            = 2,
    parameter  int Links            = 2,
    parameter  int Scheme           = 0,
    parameter  int ParityBound      = Links * (Modules * Ports - 2) + 1,
    parameter  int RunBound         = 2 * ParityBound,
    localparam int Queues           = Modules * Ports,
    localparam int QueueIndexWidth  = (Queues > 1) ? $clog2(Queues) : 1,
    localparam int GroupIndexWidth  = (Modules > 1) ? $clog2(Modules) : 1,
    localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1,
    localparam bit MasterSlave      = (Scheme == int'(SchemeCmsd)),
    localparam int LinkPointerWidth = MasterSlave ? GroupIndexWidth : QueueIndexWidth
) (
    input logic                       clk,
    input logic                       rst,
    input logic [         Queues-1:0] eligible,
    input logic [ IterationWidth-1:0] iterations_minus_one,
    input logic [          Links-1:0] grant_taken,
    input logic [QueueIndexWidth-1:0] watched_voq
);

  localparam int PotentialBound = Links * (Queues - 2) + 1;
  localparam int CountWidth = $clog2(2 * PotentialBound + 2);

  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match ();
  akm_ctrl_if control ();
  akm_reg_if regs ();

  // phase 2 grants any subset of the matches of the previous slot
  logic [Links-1:0] match_last;
  logic [Links-1:0][VoqWidth-1:0] match_voq_last;

  assign match.eligible             = eligible;
  assign match.link_enable          = '1;
  assign match.iterations_minus_one = iterations_minus_one;
  assign match.grant_ok             = grant_taken & match_last;
  assign match.grant_voq            = match_voq_last;

  always_comb begin
    control.ctrl              = '0;
    control.ctrl.sched_enable = 1'b1;
  end

  assign regs.req_valid = 1'b0;
  assign regs.req_write = 1'b0;
  assign regs.req_addr  = '0;
  assign regs.req_wdata = '0;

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

  // reset once, then a fixed watched VOQ
  logic reset_seen = 1'b0;
  logic [QueueIndexWidth-1:0] watched_start;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    watched_start <= watched_voq;
  end

  always_comb begin
    if (!reset_seen) assume (rst);
    else begin
      assume (!rst);
      assume (watched_voq == watched_start);
      assume (int'(watched_voq) < Queues);
    end
  end

  logic boundary;

  assign boundary = dut.slot_last;

  // the slot sample changes only at the edge that ends a slot
  logic [Queues-1:0] eligible_last;
  logic              started;

  always_ff @(posedge clk) begin
    eligible_last <= eligible;
    started       <= reset_seen;
  end

  always_comb begin
    if (started && !rst && dut.slot_cycle != '0) assume (eligible == eligible_last);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      match_last     <= '0;
      match_voq_last <= '0;
    end else if (boundary) begin
      match_last     <= match.match_valid;
      match_voq_last <= match.match_voq;
    end
  end

  // outcome of the watched VOQ in the matching now in phase 2
  logic pending_waiting;
  logic pending_matched;
  logic productive;
  logic all_granted;

  assign productive  = (match.grant_ok != '0);
  assign all_granted = (match.grant_ok == match_last);

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_waiting <= 1'b0;
      pending_matched <= 1'b0;
    end else if (boundary) begin
      pending_waiting <= eligible[watched_voq];
      pending_matched <= match.voq_matched[watched_voq];
    end
  end

  // Misses are counted at the edge that moves the pointers of their matching, so a count and the
  // set that it depends on change together.
  logic [1:0][CountWidth-1:0] parity_count;
  logic [CountWidth-1:0] run_count;
  logic missed;

  assign missed = pending_waiting && !pending_matched;

  always_ff @(posedge clk) begin
    if (rst) begin
      parity_count <= '0;
      run_count    <= '0;
    end else if (boundary) begin
      if (!missed) parity_count[!dut.phase1_set] <= '0;
      else if (productive) parity_count[!dut.phase1_set] <= parity_count[!dut.phase1_set] + 1'b1;

      if (!missed || !all_granted) run_count <= '0;
      else run_count <= run_count + 1'b1;
    end
  end

  // pointer sets by number
  logic [1:0][Links-1:0][LinkPointerWidth-1:0] link_set;
  logic [1:0][Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_set;

  always_comb begin
    link_set[0]  = dut.phase1_set ? dut.u_pointers.link_standby : dut.link_pointer;
    link_set[1]  = dut.phase1_set ? dut.link_pointer : dut.u_pointers.link_standby;
    slave_set[0] = dut.phase1_set ? dut.u_pointers.slave_standby : dut.slave_pointer;
    slave_set[1] = dut.phase1_set ? dut.slave_pointer : dut.u_pointers.slave_standby;
  end

  // Distance of one link to the watched VOQ in arbiter steps, from its pointers or from the
  // pointers that a grant of the given VOQ would leave. In CMSD the slave distance in the
  // watched group ranks above the master distance. The group and member of a VOQ are found by
  // comparison, to keep dividers out of the proof.
  function automatic int steps(input int from, input int to, input int width);
    return (to >= from) ? to - from : to + width - from;
  endfunction

  function automatic int advance(input int value, input int width);
    return (value + 1 == width) ? 0 : value + 1;
  endfunction

  function automatic int group_of(input int voq);
    int found;

    found = 0;
    for (int member = 0; member < Ports; member++) begin
      for (int group = 0; group < Modules; group++) begin
        if (voq == member * Modules + group) found = group;
      end
    end
    return found;
  endfunction

  function automatic int member_of(input int voq);
    int found;

    found = 0;
    for (int member = 0; member < Ports; member++) begin
      for (int group = 0; group < Modules; group++) begin
        if (voq == member * Modules + group) found = member;
      end
    end
    return found;
  endfunction

  int watched_group;
  int watched_member;

  assign watched_group  = group_of(int'(watched_voq));
  assign watched_member = member_of(int'(watched_voq));

  function automatic int distance(input int link_pointer, input int slave_pointer);
    if (MasterSlave) begin
      return steps(slave_pointer, watched_member, Ports) * Modules
          + steps(link_pointer, watched_group, Modules);
    end
    return steps(link_pointer, int'(watched_voq), Queues);
  endfunction

  function automatic int distance_now(input int set, input int link);
    return distance(int'(link_set[set][link]), int'(slave_set[set][watched_group][link]));
  endfunction

  function automatic int distance_after(input int set, input int link, input int voq);
    int slave_pointer;

    if (MasterSlave) begin
      slave_pointer = int'(slave_set[set][watched_group][link]);
      if (group_of(voq) == watched_group) slave_pointer = advance(member_of(voq), Ports);
      return distance(advance(group_of(voq), Modules), slave_pointer);
    end
    return distance(advance(voq, Queues), 0);
  endfunction

  int potential[2];
  int excess[2];

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      potential[set] = 0;
      for (int link = 0; link < Links; link++) potential[set] += distance_now(set, link);
      excess[set] = (potential[set] >= Links) ? potential[set] - Links + 1 : 0;
    end
  end

  // bounds
  always_comb begin
    if (reset_seen && !rst) begin
      for (int set = 0; set < 2; set++) begin
        assert (parity_count[set] <= CountWidth'(ParityBound));
      end
      assert (run_count <= CountWidth'(RunBound));
    end
  end

  // Helper invariants. Every link is at least one step from the watched VOQ when it misses,
  // and every match that can move a pointer brings its link closer, so the misses still to come
  // in a set are at most its potential less Links - 1.
  always_comb begin
    if (reset_seen && !rst) begin
      for (int set = 0; set < 2; set++) begin
        assert (int'(parity_count[set]) + excess[set] <= PotentialBound);
      end
      assert (int'(run_count) <= int'(parity_count[0]) + int'(parity_count[1]));

      if (boundary && eligible[watched_voq] && !match.voq_matched[watched_voq]) begin
        assert (match.match_valid != '0);
        for (int link = 0; link < Links; link++) begin
          assert (distance_now(int'(dut.phase1_set), link) > 0);
          if (match.match_valid[link]) begin
            assert (distance_after(int'(dut.phase1_set), link, int'(match.match_voq[link]))
                    < distance_now(int'(dut.phase1_set), link));
          end
        end
      end

      if (missed) begin
        assert (match_last != '0);
        for (int link = 0; link < Links; link++) begin
          assert (distance_now(int'(!dut.phase1_set), link) > 0);
          if (match_last[link]) begin
            assert (distance_after(int'(!dut.phase1_set), link, int'(match_voq_last[link]))
                    < distance_now(int'(!dut.phase1_set), link));
          end
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (reset_seen && !rst) begin
      cover (boundary && missed && productive && parity_count[!dut.phase1_set] == CountWidth'(1));
      cover (boundary && missed && all_granted && run_count == CountWidth'(2));
    end
  end

endmodule
