module akm_egress_cover #(
    parameter int Ports = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [Ports-1:0] m_axis_tvalid,
    input logic [Ports-1:0] m_axis_tready
);

  localparam int PortCountWidth = $clog2(Ports + 1);
  localparam int StallWidth = 16;

  typedef enum logic [1:0] {
    StallNone    = 2'd0,
    StallOne     = 2'd1,
    StallSeveral = 2'd2
  } stall_e;

  logic   [     Ports-1:0]                 stalled;
  logic   [     Ports-1:0]                 moving;
  logic   [     Ports-1:0][StallWidth-1:0] stall_length;
  logic                                    any_moving;
  logic                                    stall_ended;
  logic   [StallWidth-1:0]                 ended_length;
  stall_e                                  stall_kind;

  assign stalled = m_axis_tvalid & ~m_axis_tready;
  assign moving = m_axis_tvalid & m_axis_tready;
  assign any_moving = (moving != '0);

  always_comb begin
    case ($countones(
        stalled
    ))
      0: stall_kind = StallNone;
      1: stall_kind = StallOne;
      default: stall_kind = StallSeveral;
    endcase
  end

  // stall length per port, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_length <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (!stalled[port]) stall_length[port] <= '0;
        else if (stall_length[port] != '1) stall_length[port] <= stall_length[port] + 1'b1;
      end
    end
  end

  // length of the lowest port whose stall ends in this cycle
  always_comb begin
    stall_ended  = 1'b0;
    ended_length = '0;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (stall_length[port] != '0 && !stalled[port]) begin
        stall_ended  = 1'b1;
        ended_length = stall_length[port];
      end
    end
  end

  covergroup cg_egress @(posedge clk);
    option.per_instance = 0;

    stalled_ports: coverpoint stall_kind iff (rst_n) {
      bins none = {StallNone}; bins one = {StallOne}; bins several = {StallSeveral};
    }

    moving_ports: coverpoint any_moving iff (rst_n) {bins none = {1'b0}; bins some = {1'b1};}

    stalled_x_moving: cross stalled_ports, moving_ports;
  endgroup

  covergroup cg_stall_length @(posedge clk);
    option.per_instance = 0;

    length: coverpoint ended_length iff (rst_n && stall_ended) {
      bins one_cycle = {1};
      bins within_slot = {[2 : 7]};
      bins several_slots = {[8 : 63]};
      bins many_slots = {[64 : $]};
    }
  endgroup

  cg_egress egress_cover = new();
  cg_stall_length stall_length_cover = new();

endmodule
