module akm_matcher_cover
  import akm_pkg::*;
#(
    parameter int Queues = 64,
    parameter int Links  = 8,
    parameter int Scheme = 0
) (
    input logic clk,
    input logic rst,

    input logic [SlotCycleWidth-1:0] slot_cycle,
    input logic [IterationWidth-1:0] iterations_in_force,
    input logic [        Queues-1:0] eligible,
    input logic [         Links-1:0] link_enable,
    input logic [         Links-1:0] match_valid
);

  localparam int QueueCountWidth = $clog2(Queues + 1);
  localparam int LinkCountWidth = $clog2(Links + 1);

  logic                       slot_end;
  logic [QueueCountWidth-1:0] eligible_count;
  logic [ LinkCountWidth-1:0] matched_count;

  // The slot sample is taken in cycle 0, so its count is kept for the end of the slot.
  always_ff @(posedge clk) begin
    if (rst) eligible_count <= '0;
    else if (slot_cycle == '0) eligible_count <= QueueCountWidth'($countones(eligible));
  end

  assign slot_end      = (slot_cycle == SlotCycleWidth'(LastSlotCycle)) && (link_enable != '0);
  assign matched_count = LinkCountWidth'($countones(match_valid));

  covergroup cg_matcher with function sample (
      int scheme_value,
      logic [IterationWidth-1:0] iterations_value,
      logic [QueueCountWidth-1:0] eligible_value,
      logic [LinkCountWidth-1:0] matched_value
  );
    option.per_instance = 0;

    scheme: coverpoint scheme_value {
      bins crrd = {SchemeCrrd}; bins cmsd = {SchemeCmsd}; bins crrd_og = {SchemeCrrdOg};
    }

    iterations: coverpoint iterations_value {
      bins one = {0}; bins two = {1}; bins three = {2}; bins four = {3};
    }

    eligible: coverpoint eligible_value {
      bins none = {0};
      bins one = {1};
      bins up_to_links = {[2 : Links]};
      bins beyond_links = {[Links + 1 : Queues]};
    }

    matched: coverpoint matched_value {
      bins none = {0}; bins some = {[1 : Links - 1]}; bins all = {Links};
    }

    scheme_x_iterations: cross scheme, iterations;
    iterations_x_matched: cross iterations, matched;
  endgroup

  cg_matcher matcher_cover = new();

  // the group takes its values as arguments, because the coverage build binds the signals
  // that a clocked group reads to the first instance of each module specialization
  always @(posedge clk) begin
    if (!rst && slot_end) begin
      matcher_cover.sample(Scheme, iterations_in_force, eligible_count, matched_count);
    end
  end

endmodule
