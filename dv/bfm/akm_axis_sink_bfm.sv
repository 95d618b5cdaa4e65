module akm_axis_sink_bfm
  import akm_pkg::*;
  import akm_cell_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint                 cycle,
    input  logic                   tvalid,
    output logic                   tready,
    input  logic                   tlast,
    input  logic                   tuser,
    input  logic   [BeatWidth-1:0] tdata
);

  akm_sink_control control = new();

  cell_t           collected;
  int              beat_count;
  longint          first_cycle;

  bit              drive_falling;

  initial drive_falling = $test$plusargs("drive_falling");

  function automatic logic next_ready();
    case (control.mode)
      ReadyAlways: return 1'b1;
      ReadyRandom: return int'($urandom_range(99)) < control.ready_percent;
      default:     return 1'b0;
    endcase
  endfunction

  // sampled at the falling edge and driven after the rising one, or the other way round with
  // +drive_falling
  initial begin
    akm_rx_cell item;
    tready = 1'b0;
    beat_count = 0;
    forever begin
      if (drive_falling) @(posedge clk);
      else @(negedge clk);
      if (!rst_n) begin
        beat_count = 0;
      end else if (tvalid && tready) begin
        if (beat_count == 0) first_cycle = cycle;
        if (beat_count < CellBeats) collected[BeatWidth*beat_count+:BeatWidth] = tdata;
        beat_count++;
        control.beats++;
        if (tlast) begin
          item = new();
          item.data = collected;
          item.beats = beat_count;
          item.tuser = tuser;
          item.egress_port = Port;
          item.first_cycle = first_cycle;
          item.last_cycle = cycle;
          control.received.push_back(item);
          control.cells++;
          beat_count = 0;
        end
      end
      if (drive_falling) @(negedge clk);
      else @(posedge clk);
      tready <= rst_n ? next_ready() : 1'b0;
    end
  end

endmodule
