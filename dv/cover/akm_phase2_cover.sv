module akm_phase2_cover
  import akm_pkg::*;
#(
    parameter int Links  = 8,
    parameter int Scheme = 0
) (
    input logic clk,
    input logic rst,

    input logic [SlotCycleWidth-1:0] slot_cycle,
    input logic [         Links-1:0] request_valid,
    input logic [         Links-1:0] link_regular_q,
    input logic [         Links-1:0] link_open,
    input logic [         Links-1:0] link_taken,
    input logic [         Links-1:0] grant_error,
    input logic [         Links-1:0] match_valid,
    input logic [         Links-1:0] match_kept
);

  localparam int LinkCountWidth = $clog2(Links + 1);
  localparam logic [SlotCycleWidth-1:0] CheckCycle = SlotCycleWidth'(GrantCycle + 1);
  localparam logic [SlotCycleWidth-1:0] ResolveCycle = SlotCycleWidth'(GrantCycle + 2);
  localparam logic [SlotCycleWidth-1:0] LastCycle = SlotCycleWidth'(LastSlotCycle);

  typedef enum logic [1:0] {
    OutcomeAllGranted = 2'd0,
    OutcomeSomeLost   = 2'd1,
    OutcomeAllLost    = 2'd2
  } outcome_e;

  typedef enum logic [1:0] {
    OpenNone      = 2'd0,
    OpenAllTaken  = 2'd1,
    OpenSomeTaken = 2'd2,
    OpenNoneTaken = 2'd3
  } open_e;

  logic     [         Links-1:0] link_open_q;
  logic                          resolve;
  logic                          any_request;
  outcome_e                      request_outcome;
  open_e                         open_outcome;
  logic                          grant_check;
  logic                          slot_end;
  logic     [LinkCountWidth-1:0] request_count;
  logic     [LinkCountWidth-1:0] dropped_count;
  logic     [LinkCountWidth-1:0] error_count;

  // open grants are seen in cycle 5 and resolved in cycle 6
  always_ff @(posedge clk) begin
    if (rst) link_open_q <= '0;
    else if (slot_cycle == CheckCycle) link_open_q <= link_open;
  end

  assign resolve       = (slot_cycle == ResolveCycle);
  assign any_request   = (request_valid != '0);
  assign grant_check   = (slot_cycle == CheckCycle);
  assign slot_end      = (slot_cycle == LastCycle) && (match_valid != '0);

  assign request_count = LinkCountWidth'($countones(request_valid));
  assign dropped_count = LinkCountWidth'($countones(match_valid & ~match_kept));
  assign error_count   = LinkCountWidth'($countones(grant_error));

  always_comb begin
    if (link_regular_q == request_valid) request_outcome = OutcomeAllGranted;
    else if (link_regular_q == '0) request_outcome = OutcomeAllLost;
    else request_outcome = OutcomeSomeLost;

    if (link_open_q == '0) open_outcome = OpenNone;
    else if ((link_open_q & ~link_taken) == '0) open_outcome = OpenAllTaken;
    else if ((link_open_q & link_taken) == '0) open_outcome = OpenNoneTaken;
    else open_outcome = OpenSomeTaken;
  end

  covergroup cg_phase2 with function sample (
      int scheme_value,
      logic requested,
      logic [LinkCountWidth-1:0] request_value,
      outcome_e outcome_value
  );
    option.per_instance = 0;

    scheme: coverpoint scheme_value iff (requested) {
      bins crrd = {SchemeCrrd}; bins cmsd = {SchemeCmsd}; bins crrd_og = {SchemeCrrdOg};
    }

    requests: coverpoint request_value {
      bins none = {0}; bins some = {[1 : Links - 1]}; bins all = {Links};
    }

    outcome: coverpoint outcome_value iff (requested) {
      bins all_granted = {OutcomeAllGranted};
      bins some_lost = {OutcomeSomeLost};
      bins all_lost = {OutcomeAllLost};
    }

    scheme_x_outcome: cross scheme, outcome;
  endgroup

  covergroup cg_open_grant with function sample (logic open_grant_build, open_e open_value);
    option.per_instance = 0;

    open_grants: coverpoint open_value iff (open_grant_build) {
      bins none = {OpenNone};
      bins all_taken = {OpenAllTaken};
      bins some_unused = {OpenSomeTaken};
      bins all_unused = {OpenNoneTaken};
    }
  endgroup

  covergroup cg_dropped_match with function sample (
      logic open_grant_build, logic [LinkCountWidth-1:0] dropped_value
  );
    option.per_instance = 0;

    dropped: coverpoint dropped_value iff (open_grant_build) {
      bins none = {0}; bins one = {1}; bins several = {[2 : Links]};
    }
  endgroup

  covergroup cg_grant_error with function sample (logic [LinkCountWidth-1:0] error_value);
    option.per_instance = 0;

    grant_errors: coverpoint error_value {
      bins none = {0}; bins one = {1}; bins several = {[2 : Links]};
    }
  endgroup

  cg_phase2 phase2_cover = new();
  cg_open_grant open_grant_cover = new();
  cg_dropped_match dropped_match_cover = new();
  cg_grant_error grant_error_cover = new();

  // the groups take their values as arguments, because the coverage build binds the signals
  // that a clocked group reads to the first instance of each module specialization
  always @(posedge clk) begin
    if (!rst && resolve) begin
      phase2_cover.sample(Scheme, any_request, request_count, request_outcome);
      // sampled in every build, because the coverage build frees a group whose sample call
      // folds away and then writes its counters from freed memory
      open_grant_cover.sample(Scheme == SchemeCrrdOg, open_outcome);
    end
    if (!rst && slot_end) dropped_match_cover.sample(Scheme == SchemeCrrdOg, dropped_count);
    if (!rst && grant_check) grant_error_cover.sample(error_count);
  end

endmodule
