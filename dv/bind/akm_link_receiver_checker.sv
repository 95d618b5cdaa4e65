module akm_link_receiver_checker
  import akm_pkg::*;
#(
    parameter int Modules   = 8,
    parameter int Ports     = 8,
    parameter int LinkIndex = 0
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic [   ModuleWidth-1:0]                module_index,
    input logic [SlotCycleWidth-1:0]                slot_cycle,
    input logic [     SlotWidth-1:0]                slot_number,
    input logic                                     notice_cycle,
    input logic [       Modules-1:0]                notice_parity_bad,
    input logic [       Modules-1:0]                claim_now,
    input logic [       Modules-1:0][PortWidth-1:0] claim_port_now,
    input logic [       Modules-1:0]                expect_mask,
    input logic [       Modules-1:0][PortWidth-1:0] expect_port,
    input logic                                     write_valid,
    input logic                                     write_first,
    input logic                                     write_bad,
    input logic [     PortWidth-1:0]                match_port,
    input logic                                     expect_cycle,
    input logic [       Modules-1:0]                lost_pending,
    input logic [       Modules-1:0]                lost_taken,
    input logic [       Modules-1:0]                lost_new,
    input logic                                     lost_valid,
    input logic                                     arrived_valid,
    input logic                                     event_valid
);

  localparam int WriterPhase = om_writer_phase(LinkIndex);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // module index tied at the top
  a_index_range :
  assert property (int'(module_index) < Modules);
  a_index_stable :
  assert property ($stable(module_index));

  // one cell per link per slot, written at the writer phase in 8 consecutive beats
  a_first_at_phase :
  assert property (write_first |-> beat_index(slot_cycle, WriterPhase) == '0);
  a_one_cell_per_slot :
  assert property (write_first |=> !write_first [* SlotCycles - 1]);
  a_write_run :
  assert property (write_first |-> ##1 (write_valid && !write_first) [* CellBeats - 1]);
  a_write_has_first :
  assert property (write_valid && !write_first |-> $past(write_valid));
  a_port_in_range :
  assert property (write_first |-> int'(match_port) < Ports);
  a_write_known :
  assert property (!$isunknown(write_valid) && (!write_valid || !$isunknown(write_bad)));

  // every written cell is counted once for the pair occupancy
  a_arrived_after_first :
  assert property (write_first |=> arrived_valid);
  a_arrived_cause :
  assert property (arrived_valid |-> $past(write_first));

  // notices come from the om input register in the receive cycle only
  a_notice_quiet :
  assert property (notice_cycle || (claim_now == '0 && notice_parity_bad == '0));

  // claims of the last two notice cycles, with their slots
  logic [1:0]                               seen_valid;
  logic [1:0][SlotWidth-1:0]                seen_slot;
  logic [1:0][  Modules-1:0]                seen_mask;
  logic [1:0][  Modules-1:0][PortWidth-1:0] seen_port;

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_valid <= '0;
      seen_slot  <= '0;
      seen_mask  <= '0;
      seen_port  <= '0;
    end else if (notice_cycle) begin
      seen_valid <= {seen_valid[0], 1'b1};
      seen_slot  <= {seen_slot[0], slot_number};
      seen_mask  <= {seen_mask[0], claim_now};
      seen_port  <= {seen_port[0], claim_port_now};
    end
  end

  // data slot of the beat 0 now in the link register, from the cell path latency
  localparam int BeatZeroOffset = LinkIndex + ImToOmLatency;

  logic [SlotWidth+SlotCycleWidth-1:0] cycle_now;
  logic [SlotWidth+SlotCycleWidth-1:0] cell_cycle;
  logic [               SlotWidth-1:0] cell_slot;
  logic [                         1:0] seen_hit;

  assign cycle_now   = {slot_number, slot_cycle};
  assign cell_cycle  = cycle_now - ($bits(cycle_now))'(BeatZeroOffset);
  assign cell_slot   = cell_cycle[SlotCycleWidth+:SlotWidth];
  assign seen_hit[0] = seen_valid[0] && (seen_slot[0] == cell_slot);
  assign seen_hit[1] = seen_valid[1] && (seen_slot[1] == cell_slot);

  // every beat-0 cycle reads the claims of its own data slot, stored in time
  a_expect_stored :
  assert property (expect_cycle && slot_number > SlotWidth'(1) |-> seen_hit != '0);
  a_expect_claims :
  assert property (expect_cycle && seen_hit != '0 |->
      expect_mask == (seen_hit[0] ? seen_mask[0] : seen_mask[1]) &&
      expect_port == (seen_hit[0] ? seen_port[0] : seen_port[1]));
  c_expect_claim :
  cover property (expect_cycle && expect_mask != '0);

  // lost credits drain before the next slot's claims are due and never merge
  a_lost_no_merge :
  assert property ((lost_pending & ~lost_taken & lost_new) == '0);
  a_lost_drained :
  assert property (expect_cycle |-> (lost_pending & ~lost_taken) == '0);
  a_lost_sent :
  assert property ((lost_pending != '0) |-> lost_valid);
  a_lost_one_per_cycle :
  assert property (lost_valid |-> $onehot(lost_taken));
  a_event_known :
  assert property (!$isunknown(event_valid) && !$isunknown(lost_valid));

endmodule

bind akm_link_receiver akm_link_receiver_checker #(
    .Modules  (Modules),
    .Ports    (Ports),
    .LinkIndex(LinkIndex)
) u_link_receiver_checker (
    .clk              (clk),
    .rst              (rst),
    .module_index     (module_index),
    .slot_cycle       (slot_cycle),
    .slot_number      (slot_number),
    .notice_cycle     (notice_cycle),
    .notice_parity_bad(notice_parity_bad),
    .claim_now        (claim_now),
    .claim_port_now   (claim_port_now),
    .expect_mask      (expect_mask),
    .expect_port      (expect_port),
    .write_valid      (buffer_write.valid),
    .write_first      (buffer_write.first),
    .write_bad        (buffer_write.bad),
    .match_port       (match_port),
    .expect_cycle     (expect_cycle),
    .lost_pending     (lost_pending),
    .lost_taken       (lost_taken),
    .lost_new         (lost_new),
    .lost_valid       (lost.valid),
    .arrived_valid    (arrived.valid),
    .event_valid      (events.valid)
);
