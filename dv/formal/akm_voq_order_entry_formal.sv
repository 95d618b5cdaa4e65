module akm_voq_order_entry_formal
  import akm_pkg::*;
#(
    parameter  int Modules   = 2,
    parameter  int Ports     = 2,
    parameter  int PortIndex = 0,
    localparam int Queues    = Modules * Ports
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 s_axis_tvalid,
    input logic [BeatWidth-1:0] s_axis_tdata,
    input logic                 s_axis_tlast,
    input logic                 reserve_ready,
    input logic [   Queues-1:0] blocked
);

  localparam int MarkFirst = 8 * HdrSeqByte;
  localparam int MarkSecond = 8 * HdrSeqByte + 1;
  localparam int Marks = 2;

  logic s_axis_tready;

  akm_buf_wr_if #(
      .QueueWidth(VoqWidth),
      .TagWidth  (1)
  ) buffer_write ();
  akm_admit_if #(.Queues(Queues)) admit ();
  akm_event_if events ();
  akm_reg_if regs ();

  assign buffer_write.reserve_ready = reserve_ready;
  assign admit.blocked              = blocked;
  assign regs.req_valid             = 1'b0;
  assign regs.req_write             = 1'b0;
  assign regs.req_addr              = '0;
  assign regs.req_wdata             = '0;

  akm_ingress_port #(
      .Modules  (Modules),
      .Ports    (Ports),
      .PortIndex(PortIndex)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .module_index ('0),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .buffer_write (buffer_write),
      .admit        (admit),
      .events       (events),
      .regs         (regs)
  );

  // reset once, at the start
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
  end

  logic [SlotCycleWidth-1:0] slot_cycle;

  always_ff @(posedge clk) begin
    if (rst) slot_cycle <= '0;
    else slot_cycle <= slot_cycle + 1'b1;
  end

  // marks of the cells in staging and of the admitted cell
  logic                        store_first;
  logic                        store_other;
  logic [Marks-1:0]            input_mark;
  logic [      1:0][Marks-1:0] staged_mark;
  logic [Marks-1:0]            admit_mark;

  assign store_first = dut.store_beat && dut.target_beat == '0;
  assign store_other = dut.store_beat && dut.target_beat != '0;
  assign input_mark  = {s_axis_tdata[MarkSecond], s_axis_tdata[MarkFirst]};
  assign admit_mark  = admit.valid ? staged_mark[dut.candidate_slot] : '0;

  always_ff @(posedge clk) begin
    if (rst) staged_mark <= '0;
    else if (store_first) staged_mark[dut.target_slot] <= input_mark;
  end

  // each mark on at most one admitted cell and only on a first beat
  logic [Marks-1:0] admitted;
  logic [Marks-1:0] waiting;
  logic [Marks-1:0][VoqWidth-1:0] mark_voq;
  logic [Marks-1:0] enter_now;

  always_comb begin
    if (store_first) assume (input_mark != '1);
    if (store_other) assume (input_mark == '0);
    for (int m = 0; m < Marks; m++) begin
      if (admitted[m]) assume (!admit_mark[m]);
      enter_now[m] = waiting[m] && slot_cycle == SlotCycleWidth'(PortIndex);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      admitted <= '0;
      waiting  <= '0;
      mark_voq <= '0;
    end else begin
      for (int m = 0; m < Marks; m++) begin
        if (enter_now[m]) waiting[m] <= 1'b0;
        if (admit_mark[m]) begin
          admitted[m] <= 1'b1;
          waiting[m]  <= 1'b1;
          mark_voq[m] <= admit.voq;
        end
      end
    end
  end

  // the admitted marked cell is written at the next beat-0 cycle of the port
  logic             write_start;
  logic [Marks-1:0] write_mark;

  assign write_start = buffer_write.valid && buffer_write.first;
  assign write_mark  = {buffer_write.data[MarkSecond], buffer_write.data[MarkFirst]};

  always_comb begin
    if (reset_seen && !rst) begin
      for (int m = 0; m < Marks; m++) begin
        if (enter_now[m]) begin
          assert (write_start && buffer_write.queue == mark_voq[m] && write_mark[m]);
        end
        if (write_start && write_mark[m]) assert (enter_now[m]);
        if (admit_mark[m]) assert (!waiting[1-m] || enter_now[1-m]);
      end
    end
  end

  always_comb begin
    if (reset_seen && !rst) begin
      cover (enter_now[1] && admitted[0] && !waiting[0]);
    end
  end

endmodule
