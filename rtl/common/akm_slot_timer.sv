module akm_slot_timer
  import akm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst,
    output logic [SlotCycleWidth-1:0] slot_cycle,
    output logic [     SlotWidth-1:0] slot_number,
    output logic                      slot_last
);

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_cycle  <= '0;
      slot_number <= '0;
    end else begin
      slot_cycle <= slot_cycle + 1'b1;
      if (slot_cycle == SlotCycleWidth'(LastSlotCycle)) slot_number <= slot_number + 1'b1;
    end
  end

  assign slot_last = (slot_cycle == SlotCycleWidth'(LastSlotCycle));

endmodule
