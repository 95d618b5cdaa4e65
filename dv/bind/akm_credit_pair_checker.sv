module akm_credit_pair_checker
  import akm_pkg::*;
#(
    parameter  int N = 8,
    parameter  int M = 8,
    parameter  int K = 8,
    localparam int P = N * K,
    localparam int Q = N * K
) (
    input logic clk,
    input logic rst
);

  localparam int LinkCountWidth = CreditWidth + 1;
  localparam int SumWidth = CreditWidth + 4;

  longint pair_checks = 0;
  longint resumed_checks = 0;

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  function automatic bit resync_covers(int p);
    case (control.ctrl.resync_scope)
      ResyncPort:   return p == int'(control.ctrl.resync_index);
      ResyncModule: return p / N == int'(control.ctrl.resync_index);
      ResyncAll:    return 1'b1;
      default:      return 1'b0;
    endcase
  endfunction

  // detections that start a resynchronization of a port before its broadcast
  credit_msg_t [P-1:0] message;
  logic        [P-1:0] bad_message;
  logic        [K-1:0] unexpected_cell;
  logic        [P-1:0] broadcast;

  for (genvar p = 0; p < P; p++) begin : g_bus
    assign message[p] = credit_bus[p].message;
    assign bad_message[p] = message[p].valid && (credit_parity(message[p]) != message[p].parity);
    assign broadcast[p] = control.ctrl.resync_update && resync_covers(p);
  end

  for (genvar j = 0; j < K; j++) begin : g_unexpected
    logic [M-1:0] found;

    for (genvar r = 0; r < M; r++) begin : g_link
      assign found[r] = g_om[j].u_output_module.g_receiver[r].u_link_receiver.unexpected
          || g_om[j].u_output_module.g_receiver[r].u_link_receiver.misaligned;
    end

    assign unexpected_cell[j] = (found != '0);
  end

  // every pair (IM i, egress port p of OM j, VOQ v of IM i)
  for (genvar i = 0; i < K; i++) begin : g_im_side
    for (genvar j = 0; j < K; j++) begin : g_om_side
      for (genvar h = 0; h < N; h++) begin : g_pair
        localparam int PortIndex = j * N + h;
        localparam int Voq = h * K + j;

        logic                             read_now;
        logic        [   CreditWidth-1:0] landed;
        logic        [LinkCountWidth-1:0] on_link;
        logic                             snapshot;
        logic                             frozen;
        logic                             freeze_pending;
        logic                             reply_apply;
        logic                             resync_active;
        logic                             resumed;
        logic        [      SumWidth-1:0] on_bus;
        credit_msg_t                      input_message;
        logic        [      SumWidth-1:0] at_input;
        logic        [      SumWidth-1:0] pair_sum;

        assign read_now = g_im[i].u_input_module.u_voq_manager.dispatch_now[Voq];
        assign snapshot = g_om[j].u_output_module.u_credit_return.snapshot[h];
        assign frozen = g_im[i].u_input_module.u_voq_manager.u_resync.voq_frozen[Voq];
        assign freeze_pending = g_im[i].u_input_module.u_voq_manager.u_resync.freeze_staged[Voq]
            || g_im[i].u_input_module.u_voq_manager.u_resync.freeze_next[Voq];
        assign reply_apply = g_im[i].u_input_module.u_voq_manager.u_resync.reply_apply[Voq];
        assign input_message = g_im[i].u_input_module.u_voq_manager.credit_message[Voq];

        // cells read from the VOQ that the OM has neither counted nor found lost
        always_comb begin
          landed = '0;
          for (int r = 0; r < M; r++) begin
            if (g_om[j].u_output_module.u_credit_return.arrived_valid[r]
                && int'(g_om[j].u_output_module.u_credit_return.arrived_port[r]) == h
                && int'(g_om[j].u_output_module.u_credit_return.arrived_source[r]) == i) begin
              landed += 1'b1;
            end
            if (g_om[j].u_output_module.u_credit_return.lost_valid[r]
                && int'(g_om[j].u_output_module.u_credit_return.lost_port[r]) == h
                && int'(g_om[j].u_output_module.u_credit_return.lost_source[r]) == i) begin
              landed += 1'b1;
            end
          end
        end

        // A cell dropped without its notice never lands, so the snapshot, which
        // rebuilds the pair, also clears its link count.
        always_ff @(posedge clk) begin
          if (rst || snapshot) begin
            on_link <= '0;
          end else begin
            on_link <= on_link + LinkCountWidth'(read_now) - LinkCountWidth'(landed);
          end
        end

        // From a detection or a covering broadcast until the IM applies a reply
        // of its current epoch with no newer freeze behind it, the sum need not hold.
        always_ff @(posedge clk) begin
          if (rst) begin
            resync_active <= 1'b0;
            resumed       <= 1'b0;
          end else if (bad_message[PortIndex] || unexpected_cell[j] || broadcast[PortIndex]) begin
            resync_active <= 1'b1;
          end else if (reply_apply && !freeze_pending) begin
            resync_active <= 1'b0;
            resumed       <= 1'b1;
          end
        end

        // checked cycles, and those after a resynchronization, to show the check ran
        always @(posedge clk) begin
          if (!rst && !resync_active && !frozen && !bad_message[PortIndex]) begin
            pair_checks++;
            if (resumed) resumed_checks++;
          end
        end

        assign on_bus = (message[PortIndex].valid && !message[PortIndex].reply
                         && int'(message[PortIndex].source) == i)
            ? SumWidth'(message[PortIndex].count) : '0;
        assign at_input = (input_message.valid && !input_message.reply
                           && int'(input_message.source) == i
                           && credit_parity(
            input_message
        ) == input_message.parity) ? SumWidth'(input_message.count) : '0;
        assign pair_sum = SumWidth'(g_im[i].u_input_module.u_voq_manager.credit_count[Voq])
            + SumWidth'(g_im[i].u_input_module.u_voq_manager.arrival_count[Voq])
            + SumWidth'(g_im[i].u_input_module.u_voq_manager.inflight_count[Voq])
            + SumWidth'(on_link)
            + SumWidth'(g_om[j].u_output_module.u_credit_return.pending_count[h][i])
            + on_bus
            + at_input
            + SumWidth'(g_om[j].u_output_module.u_credit_return.pair_occupancy[h][i]);

        a_pair_credits :
        assert property (!resync_active && !frozen && !bad_message[PortIndex]
            |-> pair_sum == SumWidth'(OmCellsPerPair))
        else $error("credit pair checker: IM %0d port %0d sums to %0d", i, PortIndex, pair_sum);

        a_link_count :
        assert property (!resync_active |-> landed <= on_link)
        else
          $error("credit pair checker: IM %0d port %0d lands a cell it never sent", i, PortIndex);
      end
    end
  end

  final begin
    $display("credit pair checker: %0d pair checks, %0d after a resynchronization", pair_checks,
             resumed_checks);
  end

endmodule
