module akm_voq_resync
  import akm_pkg::*;
#(
    parameter  int Modules = 8,
    parameter  int Ports   = 8,
    localparam int Queues  = Modules * Ports
) (
    input logic clk,
    input logic rst,

    input logic [ModuleWidth-1:0] module_index,

    input logic slot_first,
    input logic slot_last,

    input logic                                   resync_update,
    input resync_scope_e                          resync_scope,
    input logic          [   FabricPortWidth-1:0] resync_index,
    input logic          [ResyncTimeoutWidth-1:0] resync_timeout,

    input credit_msg_t [Queues-1:0] credit_message,

    output logic [Queues-1:0]                  voq_frozen,
    output logic [Queues-1:0]                  freeze_next,
    output logic [Queues-1:0]                  credit_take,
    output logic [Queues-1:0]                  reply_apply,
    output logic [Queues-1:0][CreditWidth-1:0] reply_credits,
    output logic [Queues-1:0]                  timeout_expired
);

  localparam logic [ResyncTimeoutWidth-1:0] MinTimeout = ResyncTimeoutWidth'(MinResyncTimeout);
  localparam logic [CreditWidth-1:0] PairCredits = CreditWidth'(OmCellsPerPair);

  logic [            Queues-1:0]                         cover_update;
  logic [            Queues-1:0]                         freeze_staged;
  logic [            Queues-1:0]                         freeze_now;
  logic [            Queues-1:0][        EpochWidth-1:0] steps_staged;
  logic [            Queues-1:0][        EpochWidth-1:0] steps_next;
  logic [            Queues-1:0][        EpochWidth-1:0] epoch;
  logic [            Queues-1:0][ResyncTimeoutWidth-1:0] frozen_slots;
  logic [ResyncTimeoutWidth-1:0]                         timeout_limit;
  logic [            Queues-1:0]                         message_good;
  logic [            Queues-1:0]                         reply_take;

  // ports covered by an update, in queue order
  always_comb begin
    for (int j = 0; j < Modules; j++) begin
      for (int h = 0; h < Ports; h++) begin
        cover_update[h*Modules+j] = resync_update & ((resync_scope == ResyncAll) |
            ((resync_scope == ResyncModule) & (resync_index == FabricPortWidth'(j))) |
            ((resync_scope == ResyncPort) & (resync_index == FabricPortWidth'(j * Ports + h))));
      end
    end
  end

  // an update of slot t is staged at the end of slot t and applied at the end of slot t+1
  // the epoch advances once for every update, so several updates of one slot add up,
  // as they do in the output modules
  always_ff @(posedge clk) begin
    if (rst) begin
      freeze_staged <= '0;
      freeze_next   <= '0;
      steps_staged  <= '0;
      steps_next    <= '0;
    end else if (slot_last) begin
      freeze_staged <= '0;
      freeze_next   <= freeze_staged | cover_update;
      steps_staged  <= '0;
      for (int v = 0; v < Queues; v++) begin
        steps_next[v] <= steps_staged[v] + EpochWidth'(cover_update[v]);
      end
    end else begin
      freeze_staged <= freeze_staged | cover_update;
      for (int v = 0; v < Queues; v++) begin
        steps_staged[v] <= steps_staged[v] + EpochWidth'(cover_update[v]);
      end
    end
  end

  assign freeze_now = slot_last ? freeze_next : '0;
  assign timeout_limit = (resync_timeout < MinTimeout) ? MinTimeout : resync_timeout;

  // message checks
  always_comb begin
    for (int v = 0; v < Queues; v++) begin
      message_good[v] = credit_message[v].valid &
          (credit_message[v].source == module_index) &
          (credit_parity(credit_message[v]) == credit_message[v].parity) &
          (credit_message[v].epoch == epoch[v]);
      credit_take[v] = message_good[v] & !credit_message[v].reply & !voq_frozen[v];
      reply_take[v] = message_good[v] & credit_message[v].reply & voq_frozen[v] & !freeze_now[v];
      timeout_expired[v] = slot_first & voq_frozen[v] & (frozen_slots[v] >= timeout_limit) &
          !cover_update[v];
    end
  end

  // freeze, epoch, reply and timeout per port
  always_ff @(posedge clk) begin
    if (rst) begin
      voq_frozen    <= '0;
      epoch         <= '0;
      frozen_slots  <= '0;
      reply_apply   <= '0;
      reply_credits <= '0;
    end else begin
      for (int v = 0; v < Queues; v++) begin
        reply_apply[v] <= reply_take[v];
        reply_credits[v] <= (credit_message[v].count >= PairCredits) ?
            '0 : PairCredits - credit_message[v].count;

        if (freeze_now[v]) begin
          voq_frozen[v] <= 1'b1;
          epoch[v]      <= epoch[v] + steps_next[v];
        end else if (reply_apply[v]) begin
          voq_frozen[v] <= 1'b0;
        end

        // A change that covers the port restarts the count as soon as it is seen, because its
        // freeze lands two slots later and a timeout in between would only start a third resync.
        if (freeze_now[v] || timeout_expired[v] || cover_update[v]) begin
          frozen_slots[v] <= '0;
        end else if (slot_last && voq_frozen[v] && frozen_slots[v] != '1) begin
          frozen_slots[v] <= frozen_slots[v] + ResyncTimeoutWidth'(1);
        end
      end
    end
  end

endmodule
