module akm_crossbar_checker
  import akm_pkg::*;
#(
    parameter int Modules = 8
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] central_index,

    input logic [SlotCycleWidth-1:0] slot_cycle,

    input logic [Modules-1:0]                  cfg_valid,
    input logic [Modules-1:0][ModuleWidth-1:0] cfg_select,
    input logic [Modules-1:0]                  active_valid,
    input logic [Modules-1:0][ModuleWidth-1:0] active_select,

    input logic       [Modules-1:0][BeatWidth-1:0] in_data,
    input link_side_t [Modules-1:0]                in_side,
    input logic       [Modules-1:0][BeatWidth-1:0] out_data,
    input link_side_t [Modules-1:0]                out_side
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // index held from the end of reset
  a_index_stable :
  assert property (!$past(rst) |-> $stable(central_index));

  int switch_cycle;
  bit switch_in_next_slot;

  assign switch_cycle = (int'(central_index) + ImToLinkLatency) % SlotCycles;
  assign switch_in_next_slot = (int'(central_index) + ImToLinkLatency) >= SlotCycles;

  // configurations of the current and the two previous data slots
  logic [Modules-1:0]                  previous_valid;
  logic [Modules-1:0][ModuleWidth-1:0] previous_select;
  logic [Modules-1:0]                  older_valid;
  logic [Modules-1:0][ModuleWidth-1:0] older_select;
  logic [Modules-1:0]                  in_force_valid;
  logic [Modules-1:0][ModuleWidth-1:0] in_force_select;
  int                                  slots_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      previous_valid  <= '0;
      previous_select <= '0;
      older_valid     <= '0;
      older_select    <= '0;
      slots_seen      <= 0;
    end else if (slot_cycle == SlotCycleWidth'(LastSlotCycle)) begin
      older_valid     <= previous_valid;
      older_select    <= previous_select;
      previous_valid  <= cfg_valid;
      previous_select <= cfg_select;
      if (slots_seen < 3) slots_seen <= slots_seen + 1;
    end
  end

  // the configuration of data slot s covers captures 8s+r+3 to 8s+r+10
  always_comb begin
    automatic int age;
    if (switch_in_next_slot) age = (int'(slot_cycle) >= switch_cycle) ? 1 : 2;
    else age = (int'(slot_cycle) >= switch_cycle) ? 0 : 1;
    case (age)
      0: begin
        in_force_valid  = cfg_valid;
        in_force_select = cfg_select;
      end
      1: begin
        in_force_valid  = previous_valid;
        in_force_select = previous_select;
      end
      default: begin
        in_force_valid  = older_valid;
        in_force_select = older_select;
      end
    endcase
  end

  a_configuration_in_force :
  assert property (slots_seen == 3 |->
      active_valid == in_force_valid
      && (active_select & in_force_select) == in_force_select);

  a_switch_at_own_phase :
  assert property (!$stable(
      active_valid
  ) || !$stable(
      active_select
  ) |-> int'(slot_cycle) == switch_cycle);

  logic       [Modules-1:0][BeatWidth-1:0] selected_data;
  link_side_t [Modules-1:0]                selected_side;

  always_comb begin
    for (int j = 0; j < Modules; j++) begin
      selected_data[j] = in_data[active_select[j]];
      selected_side[j] = in_side[active_select[j]];
    end
  end

  for (genvar j = 0; j < Modules; j++) begin : g_output
    a_select_range :
    assert property (active_valid[j] |-> int'(active_select[j]) < Modules);

    a_output_follows_input :
    assert property (!$past(
        rst
    ) && $past(
        active_valid[j]
    ) |-> out_data[j] == $past(
        selected_data[j]
    ) && out_side[j] == $past(
        selected_side[j]
    ));

    a_unconfigured_output_zero :
    assert property (!$past(
        rst
    ) && !$past(
        active_valid[j]
    ) |-> out_data[j] == '0 && out_side[j] == '0);

    c_output_carries_cell :
    cover property (out_side[j].valid && out_side[j].first);
  end

  c_switch_with_change :
  cover property (!$stable(active_select) && active_valid != '0);

endmodule

bind akm_crossbar akm_crossbar_checker #(
    .Modules(Modules)
) u_crossbar_checker (
    .clk          (clk),
    .rst          (rst),
    .central_index(central_index),
    .slot_cycle   (slot_cycle),
    .cfg_valid    (cfg.valid),
    .cfg_select   (cfg.select),
    .active_valid (active_valid),
    .active_select(active_select),
    .in_data      (in_data),
    .in_side      (in_side),
    .out_data     (out_data),
    .out_side     (out_side)
);
