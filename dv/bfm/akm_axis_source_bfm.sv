module akm_axis_source_bfm
  import akm_pkg::*;
  import akm_cell_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint                 cycle,
    output logic                   tvalid,
    input  logic                   tready,
    output logic                   tlast,
    output logic   [BeatWidth-1:0] tdata
);

  akm_source_control control = new();
  longint            beat_cycle;

  // With +drive_falling every beat changes at the falling edge, and its handshake is read at
  // the rising edge that takes it.
  bit                drive_falling;

  initial drive_falling = $test$plusargs("drive_falling");

  task automatic drive_edge();
    if (drive_falling) @(negedge clk);
    else @(posedge clk);
  endtask

  task automatic sample_edge();
    if (drive_falling) @(posedge clk);
    else @(negedge clk);
  endtask

  // present one beat and wait for its handshake
  task automatic drive_beat(input beat_t data, input logic last, output bit done);
    bit taken;
    while (control.gap_percent > 0 && int'($urandom_range(
        99
    )) < control.gap_percent && !control.abort_request) begin
      tvalid <= 1'b0;
      drive_edge();
    end
    tvalid <= 1'b1;
    tdata  <= data;
    tlast  <= last;
    taken = 0;
    while (!taken && !control.abort_request) begin
      sample_edge();
      taken = tready;
      beat_cycle = cycle;
      drive_edge();
    end
    done = taken && !control.abort_request;
  endtask

  // a framing fault ends the cell early with tlast
  task automatic send_cell(input akm_cell item);
    int beats;
    bit done;
    beats = (item.fault == FaultFraming) ? item.framing_beats : CellBeats;
    for (int b = 0; b < beats; b++) begin
      drive_beat(beat_of(item.data, b % CellBeats), b == beats - 1, done);
      if (!done) break;
      if (b == 0) item.first_cycle = beat_cycle;
      if (b == beats - 1) begin
        item.last_cycle = beat_cycle;
        item.sent = 1;
        control.cells_sent++;
        control.completed.push_back(item);
      end
    end
  endtask

  // drop the cell in progress and everything queued
  task automatic abort();
    control.pending.delete();
    control.abort_request = 1;
    @(posedge clk);
    while (control.busy) @(posedge clk);
    control.abort_request = 0;
  endtask

  initial begin
    akm_cell next_item;
    tvalid = 1'b0;
    tlast  = 1'b0;
    tdata  = '0;
    // The bus is idled here and not at the end of send_cell. Verilator 5.052 can apply a
    // nonblocking assignment of a calling task after that of the task it called in the same
    // time step, which took tvalid away from the first beat of a back-to-back cell.
    forever begin
      if (control.pending.size() == 0 || control.abort_request) begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
        drive_edge();
      end else begin
        control.busy = 1;
        // pop before the call, as an argument with a side effect was evaluated more than once
        next_item = control.pending.pop_front();
        send_cell(next_item);
        control.busy = 0;
      end
    end
  end

endmodule
