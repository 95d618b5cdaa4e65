module akm_dispatch_matcher
  import akm_pkg::*;
#(
    parameter  int Modules = 8,
    parameter  int Ports   = 8,
    parameter  int Links   = 8,
    parameter  int Scheme  = 0,
    localparam int Queues  = Modules * Ports
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    akm_match_if.matcher match,
    akm_ctrl_if.unit     control,
    akm_reg_if.slave     regs
);

  localparam int QueueIndexWidth = (Queues > 1) ? $clog2(Queues) : 1;
  localparam int LinkIndexWidth = (Links > 1) ? $clog2(Links) : 1;
  localparam int GroupIndexWidth = (Modules > 1) ? $clog2(Modules) : 1;
  localparam int MemberIndexWidth = (Ports > 1) ? $clog2(Ports) : 1;
  localparam bit MasterSlave = (Scheme == int'(SchemeCmsd));
  localparam int LinkPointerWidth = MasterSlave ? GroupIndexWidth : QueueIndexWidth;

  // slot timing
  logic [SlotCycleWidth-1:0] slot_cycle;
  logic                      slot_last;
  // verilator lint_off UNUSEDSIGNAL
  // phase 1 needs the slot cycle and the parity of the slot number only
  logic [     SlotWidth-1:0] slot_number;
  // verilator lint_on UNUSEDSIGNAL
  logic                      phase1_set;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  // Phase 1 of slot s reads pointer set s mod 2. Every CM derives the set of its phase 2 from
  // its own slot timer, so no message carries it.
  assign phase1_set = slot_number[0];

  // pointer store
  logic [Links-1:0][LinkPointerWidth-1:0] link_pointer;
  logic [Queues-1:0][LinkIndexWidth-1:0] voq_pointer;
  // verilator lint_off UNUSEDSIGNAL
  // read by the cmsd grant step only
  logic [Modules-1:0][Links-1:0][MemberIndexWidth-1:0] slave_pointer;
  // verilator lint_on UNUSEDSIGNAL

  akm_matcher_pointers #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_pointers (
      .clk          (clk),
      .rst          (rst),
      .module_index (module_index),
      .slot_last    (slot_last),
      .active_set   (phase1_set),
      .sched_enable (control.ctrl.sched_enable),
      .grant_ok     (match.grant_ok),
      .grant_voq    (match.grant_voq),
      .link_pointer (link_pointer),
      .voq_pointer  (voq_pointer),
      .slave_pointer(slave_pointer),
      .regs         (regs)
  );

  // iteration schedule
  logic [IterationWidth-1:0] iterations_q;
  logic [IterationWidth-1:0] iteration;
  logic                      grant_step;
  logic                      accept_step;
  logic                      iteration_runs;

  // Iteration 0 always runs, so the count is sampled at the end of cycle 0 and first used in
  // cycle 1.
  always_ff @(posedge clk) begin
    if (rst) iterations_q <= '1;
    else if (slot_cycle == '0) iterations_q <= match.iterations_minus_one;
  end

  assign iteration      = slot_cycle[SlotCycleWidth-1:1];
  assign grant_step     = !slot_cycle[0];
  assign accept_step    = slot_cycle[0];
  assign iteration_runs = (iteration <= iterations_q);

  // matching state
  logic [Queues-1:0]                      voq_matched_q;
  logic [ Links-1:0]                      link_matched_q;
  logic [ Links-1:0][QueueIndexWidth-1:0] match_voq_q;
  logic [Queues-1:0][          Links-1:0] voq_grant_q;

  // grant step
  logic [Queues-1:0]                      available;
  logic [ Links-1:0]                      link_request;
  logic [ Links-1:0]                      grant_valid;
  logic [ Links-1:0][         Queues-1:0] grant;
  logic [ Links-1:0][QueueIndexWidth-1:0] grant_index;
  logic [Queues-1:0][          Links-1:0] voq_grant_next;
  logic [Queues-1:0]                      voq_granted;

  assign available    = match.eligible & ~voq_matched_q;
  assign link_request = match.link_enable & ~link_matched_q & {Links{iteration_runs}};

  if (MasterSlave) begin : g_cmsd
    akm_matcher_cmsd_grant #(
        .Modules(Modules),
        .Ports  (Ports),
        .Links  (Links)
    ) u_grant (
        .available     (available),
        .link_request  (link_request),
        .master_pointer(link_pointer),
        .slave_pointer (slave_pointer),
        .grant_valid   (grant_valid),
        .grant         (grant),
        .grant_index   (grant_index)
    );
  end else begin : g_crrd
    akm_matcher_crrd_grant #(
        .Queues(Queues),
        .Links (Links)
    ) u_grant (
        .available   (available),
        .link_request(link_request),
        .link_pointer(link_pointer),
        .grant_valid (grant_valid),
        .grant       (grant),
        .grant_index (grant_index)
    );
  end

  always_comb begin
    for (int voq = 0; voq < Queues; voq++) begin
      for (int link = 0; link < Links; link++) begin
        voq_grant_next[voq][link] = grant[link][voq];
      end
      voq_granted[voq] = |voq_grant_next[voq];
    end
  end

  // accept step
  logic [Queues-1:0][Links-1:0] accept;
  logic [ Links-1:0]            link_accepted;

  for (genvar voq = 0; voq < Queues; voq++) begin : g_voq
    // verilator lint_off PINCONNECTEMPTY
    akm_rr_arbiter #(
        .Width(Links)
    ) u_voq_arbiter (
        .request    (voq_grant_q[voq]),
        .pointer    (voq_pointer[voq]),
        .grant_valid(),
        .grant      (accept[voq]),
        .grant_index()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  always_comb begin
    link_accepted = '0;
    for (int voq = 0; voq < Queues; voq++) link_accepted = link_accepted | accept[voq];
  end

  // A VOQ granted in any iteration always accepts one of its grants, so it is marked matched
  // at the grant step. This keeps voq_matched a register output in cycle 7.
  always_ff @(posedge clk) begin
    if (rst) begin
      voq_grant_q    <= '0;
      voq_matched_q  <= '0;
      link_matched_q <= '0;
      match_voq_q    <= '0;
    end else if (grant_step) begin
      voq_grant_q   <= voq_grant_next;
      voq_matched_q <= voq_matched_q | voq_granted;
      for (int link = 0; link < Links; link++) begin
        if (grant_valid[link]) match_voq_q[link] <= grant_index[link];
      end
    end else if (slot_last) begin
      voq_matched_q  <= '0;
      link_matched_q <= '0;
    end else begin
      link_matched_q <= link_matched_q | link_accepted;
    end
  end

  // outputs to the VOQ manager
  assign match.match_valid = link_matched_q | ({Links{accept_step}} & link_accepted);
  assign match.voq_matched = voq_matched_q;

  always_comb begin
    match.match_voq = '0;
    for (int link = 0; link < Links; link++) begin
      match.match_voq[link][QueueIndexWidth-1:0] = match_voq_q[link];
    end
  end

endmodule
