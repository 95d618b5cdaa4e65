module akm_voq_watchdog
  import akm_pkg::*;
#(
    parameter int Queues = 64
) (
    input logic clk,
    input logic rst,

    input logic                     slot_last,
    input logic [WatchdogWidth-1:0] threshold,

    input logic [Queues-1:0] in_sample,
    input logic [Queues-1:0] granted,

    output logic [Queues-1:0] starved
);

  logic [       Queues-1:0][WatchdogWidth-1:0] waiting_slots;
  logic [       Queues-1:0]                    reported;
  logic [WatchdogWidth-1:0]                    threshold_less_one;

  assign threshold_less_one = threshold - WatchdogWidth'(1);

  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      starved[v] = slot_last & in_sample[v] & !granted[v] & !reported[v] & (threshold != '0) &
          (waiting_slots[v] >= threshold_less_one);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting_slots <= '0;
      reported      <= '0;
    end else if (slot_last) begin
      for (int v = 0; v < Queues; v++) begin
        if (granted[v]) begin
          waiting_slots[v] <= '0;
          reported[v]      <= 1'b0;
        end else if (in_sample[v]) begin
          if (waiting_slots[v] != '1) waiting_slots[v] <= waiting_slots[v] + WatchdogWidth'(1);
          if (starved[v]) reported[v] <= 1'b1;
        end
      end
    end
  end

endmodule
