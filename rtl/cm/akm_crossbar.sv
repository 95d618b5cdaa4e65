module akm_crossbar
  import akm_pkg::*;
#(
    parameter int Modules = 8
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] central_index,

    akm_xbar_cfg_if.crossbar cfg,
    akm_link_if.rx           link_in [Modules],
    akm_link_if.tx           link_out[Modules]
);

  // The configuration of data slot s is copied in cycle PendingCycle of
  // slot s and made active at the end of cycle (switch - 1), which for a
  // late central index lies in slot s+1. Cycle 1 is the one copy point that
  // fits every central index from 0 to 7.
  localparam int PendingCycle = 1;
  localparam int SelectSpan = 2 ** ModuleWidth;

  if (SlotCycles != 2 ** SlotCycleWidth) begin : g_bad_cycle_width
    $error("crossbar switch cycle wraps by truncation and needs a power-of-two slot");
  end

  // every value the index port can take
  for (genvar index = 0; index < 2 ** ModuleWidth; index++) begin : g_phase_check
    localparam int LoadOffset = index + ImToLinkLatency - 1;

    if (LoadOffset <= PendingCycle || LoadOffset > PendingCycle + SlotCycles) begin : g_bad_phase
      $error("crossbar copy point does not fit central index %0d", index);
    end
  end

  logic       [SlotCycleWidth-1:0]                  slot_cycle;
  logic       [     SlotWidth-1:0]                  slot_number;
  logic                                             slot_last;

  logic       [       Modules-1:0]                  pending_valid;
  logic       [       Modules-1:0][ModuleWidth-1:0] pending_select;
  logic       [       Modules-1:0]                  active_valid;
  logic       [       Modules-1:0][ModuleWidth-1:0] active_select;

  logic       [       Modules-1:0][  BeatWidth-1:0] in_data;
  link_side_t [       Modules-1:0]                  in_side;
  logic       [       Modules-1:0][  BeatWidth-1:0] out_data;
  link_side_t [       Modules-1:0]                  out_side;
  logic       [    SelectSpan-1:0][  BeatWidth-1:0] select_data;
  link_side_t [    SelectSpan-1:0]                  select_side;

  logic       [SlotCycleWidth-1:0]                  load_cycle;

  akm_slot_timer u_slot_timer (
      .clk        (clk),
      .rst        (rst),
      .slot_cycle (slot_cycle),
      .slot_number(slot_number),
      .slot_last  (slot_last)
  );

  // load one cycle ahead of the switch
  assign load_cycle = crossbar_switch_cycle(central_index) - SlotCycleWidth'(1);

  // configuration copy and switch
  always_ff @(posedge clk) begin
    if (rst) begin
      pending_valid  <= '0;
      pending_select <= '0;
      active_valid   <= '0;
      active_select  <= '0;
    end else begin
      if (slot_cycle == SlotCycleWidth'(PendingCycle)) begin
        pending_valid  <= cfg.valid;
        pending_select <= cfg.select;
      end
      if (slot_cycle == load_cycle) begin
        active_valid  <= pending_valid;
        active_select <= pending_select;
      end
    end
  end

  for (genvar link = 0; link < Modules; link++) begin : g_link
    assign in_data[link]       = link_in[link].data;
    assign in_side[link]       = link_in[link].side;
    assign link_out[link].data = out_data[link];
    assign link_out[link].side = out_side[link];
  end

  // Select values past the last IM read an idle link, so that a smaller fabric
  // has no read past the end of the inputs.
  for (genvar link = 0; link < SelectSpan; link++) begin : g_select
    if (link < Modules) begin : g_used
      assign select_data[link] = in_data[link];
      assign select_side[link] = in_side[link];
    end else begin : g_idle
      assign select_data[link] = '0;
      assign select_side[link] = '0;
    end
  end

  // output registers
  always_ff @(posedge clk) begin
    if (rst) begin
      out_side <= '0;
    end else begin
      for (int output_index = 0; output_index < Modules; output_index++) begin
        out_side[output_index] <= active_valid[output_index] ?
            select_side[active_select[output_index]] : '0;
      end
    end
  end

  // data follows the configuration, reset clears it through active_valid
  always_ff @(posedge clk) begin
    for (int output_index = 0; output_index < Modules; output_index++) begin
      out_data[output_index] <= active_valid[output_index] ?
          select_data[active_select[output_index]] : '0;
    end
  end

  logic unused_timer;
  assign unused_timer = ^{slot_number, slot_last};

endmodule
