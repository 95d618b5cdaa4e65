module akm_link_receiver_checker
  import akm_pkg::*;
#(
    parameter int Modules   = 8,
    parameter int Ports     = 8,
    parameter int LinkIndex = 0
) (
    input logic                      clk,
    input logic                      rst,
    input logic [SlotCycleWidth-1:0] slot_cycle,
    input logic                      write_valid,
    input logic                      write_first,
    input logic                      write_bad,
    input logic [     PortWidth-1:0] match_port,
    input logic                      expect_cycle,
    input logic [       Modules-1:0] lost_pending,
    input logic [       Modules-1:0] lost_taken,
    input logic [       Modules-1:0] lost_new,
    input logic                      lost_valid,
    input logic                      arrived_valid,
    input logic                      event_valid
);

  localparam int WriterPhase = om_writer_phase(LinkIndex);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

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
    .clk          (clk),
    .rst          (rst),
    .slot_cycle   (slot_cycle),
    .write_valid  (buffer_write.valid),
    .write_first  (buffer_write.first),
    .write_bad    (buffer_write.bad),
    .match_port   (match_port),
    .expect_cycle (expect_cycle),
    .lost_pending (lost_pending),
    .lost_taken   (lost_taken),
    .lost_new     (lost_new),
    .lost_valid   (lost.valid),
    .arrived_valid(arrived.valid),
    .event_valid  (events.valid)
);
