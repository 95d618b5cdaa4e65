module akm_voq_open_grant
  import akm_pkg::*;
#(
    parameter  int Modules    = 8,
    parameter  int Ports      = 8,
    parameter  int Links      = 8,
    localparam int Queues     = Modules * Ports,
    localparam int CountWidth = $clog2(((Ports > Links) ? Ports : Links) + 1)
) (
    input logic clk,
    input logic rst,

    input logic [SlotCycleWidth-1:0] slot_cycle,

    // live levels, sampled in cycle 0
    input logic [Queues-1:0] cells_one,
    input logic [Queues-1:0] cells_two,
    input logic [Queues-1:0] credits_one,
    input logic [Queues-1:0] credits_two,
    input logic [Queues-1:0] voq_frozen,

    // phase-2 outcome, cycle 5
    input logic [ Links-1:0]                  link_open,
    input logic [ Links-1:0][ModuleWidth-1:0] link_module,
    input logic [Queues-1:0]                  voq_lost,
    input logic [Queues-1:0]                  voq_granted,

    // resolution, cycle 6
    output logic [Links-1:0]               link_taken,
    output logic [Links-1:0][VoqWidth-1:0] link_voq,

    // registered, valid in cycle 7
    output logic [Queues-1:0] voq_taken,
    output logic [Queues-1:0] voq_drop
);

  localparam logic [SlotCycleWidth-1:0] SampleCycle = SlotCycleWidth'(0);
  localparam logic [SlotCycleWidth-1:0] CheckCycle = SlotCycleWidth'(GrantCycle + 1);
  localparam logic [SlotCycleWidth-1:0] ResolveCycle = SlotCycleWidth'(GrantCycle + 2);

  logic [Queues-1:0]                  sample_cells_one;
  logic [Queues-1:0]                  sample_cells_two;
  logic [Queues-1:0]                  sample_credits_one;
  logic [Queues-1:0]                  sample_credits_two;
  logic [Queues-1:0]                  sample_frozen;

  logic [Queues-1:0]                  candidate;
  logic [Queues-1:0]                  last_unit;
  logic [Queues-1:0]                  candidate_q;
  logic [Queues-1:0]                  last_unit_q;

  logic [ Links-1:0][ CountWidth-1:0] rank;
  logic [ Links-1:0][ CountWidth-1:0] rank_q;
  logic [ Links-1:0]                  link_open_q;
  logic [ Links-1:0][ModuleWidth-1:0] link_module_q;

  logic [ Links-1:0][      Ports-1:0] pick;
  logic [Queues-1:0]                  voq_taken_next;

  // slot sample of the current slot
  always_ff @(posedge clk) begin
    if (rst) begin
      sample_cells_one   <= '0;
      sample_cells_two   <= '0;
      sample_credits_one <= '0;
      sample_credits_two <= '0;
      sample_frozen      <= '0;
    end else if (slot_cycle == SampleCycle) begin
      sample_cells_one   <= cells_one;
      sample_cells_two   <= cells_two;
      sample_credits_one <= credits_one;
      sample_credits_two <= credits_two;
      sample_frozen      <= voq_frozen;
    end
  end

  // candidates after the regular outcome
  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      logic cells_left;
      logic credits_left;
      logic cells_last;
      logic credits_last;
      cells_left = sample_cells_one[v] | voq_lost[v];
      credits_left = sample_credits_one[v] | voq_lost[v];
      cells_last   = voq_lost[v] ? !sample_cells_one[v] : (sample_cells_one[v] & !sample_cells_two[v]);
      credits_last = voq_lost[v] ? !sample_credits_one[v] :
          (sample_credits_one[v] & !sample_credits_two[v]);
      candidate[v] = cells_left & credits_left & !voq_granted[v] & !sample_frozen[v];
      last_unit[v] = cells_last | credits_last;
    end
  end

  // open grants ahead on the same module
  always_comb begin
    for (int r = 0; r < Links; r++) begin
      rank[r] = '0;
      for (int lower = 0; lower < r; lower++) begin
        if (link_open[lower] && link_module[lower] == link_module[r]) begin
          rank[r] = rank[r] + CountWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      candidate_q   <= '0;
      last_unit_q   <= '0;
      rank_q        <= '0;
      link_open_q   <= '0;
      link_module_q <= '0;
    end else if (slot_cycle == CheckCycle) begin
      candidate_q   <= candidate;
      last_unit_q   <= last_unit;
      rank_q        <= rank;
      link_open_q   <= link_open;
      link_module_q <= link_module;
    end
  end

  // link r takes the candidate of its group whose rank matches its own, which
  // gives the same result as resolving the links one after another
  always_comb begin
    voq_taken_next = '0;
    for (int r = 0; r < Links; r++) begin
      logic [     Ports-1:0] group;
      logic [CountWidth-1:0] ahead;
      group = '0;
      for (int h = 0; h < Ports; h++) begin
        for (int j = 0; j < Modules; j++) begin
          if (link_module_q[r] == ModuleWidth'(j)) group[h] = candidate_q[h*Modules+j];
        end
      end

      ahead   = '0;
      pick[r] = '0;
      for (int h = 0; h < Ports; h++) begin
        if (group[h] && ahead == rank_q[r]) pick[r][h] = link_open_q[r];
        ahead = ahead + CountWidth'(group[h]);
      end

      link_taken[r] = (pick[r] != '0);
      link_voq[r]   = '0;
      for (int h = 0; h < Ports; h++) begin
        if (pick[r][h]) link_voq[r] = VoqWidth'(h * Modules) + VoqWidth'(link_module_q[r]);
      end

      for (int h = 0; h < Ports; h++) begin
        for (int j = 0; j < Modules; j++) begin
          if (pick[r][h] && link_module_q[r] == ModuleWidth'(j)) begin
            voq_taken_next[h*Modules+j] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      voq_taken <= '0;
      voq_drop  <= '0;
    end else if (slot_cycle == ResolveCycle) begin
      voq_taken <= voq_taken_next;
      voq_drop  <= voq_taken_next & last_unit_q;
    end
  end

endmodule
