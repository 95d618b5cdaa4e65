module akm_port_counters
  import akm_pkg::*;
#(
    parameter int Counters = 1,
    parameter logic [3:0] IndSpace = 4'h1,
    localparam int ItemWidth = 6
) (
    input logic clk,
    input logic rst,

    input logic [FabricPortWidth-1:0] fabric_port,

    input logic [Counters-1:0] increment,

    akm_reg_if.slave regs
);

  logic [Counters-1:0][IndDataWidth-1:0] counters;

  always_ff @(posedge clk) begin
    if (rst) begin
      counters <= '0;
    end else begin
      for (int item = 0; item < Counters; item++) begin
        if (increment[item]) counters[item] <= counters[item] + 1'b1;
      end
    end
  end

  // indirect reads, answered two cycles after the request
  logic                    reg_hit;
  logic                    reg_write;
  logic [   ItemWidth-1:0] reg_item;
  logic [IndDataWidth-1:0] counter_value;

  always_comb begin
    counter_value = '0;
    for (int item = 0; item < Counters; item++) begin
      if (int'(reg_item) == item) counter_value = counters[item];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reg_hit        <= 1'b0;
      regs.rsp_valid <= 1'b0;
      regs.rsp_error <= 1'b0;
      regs.rsp_rdata <= '0;
    end else begin
      reg_hit        <= regs.req_valid && (regs.req_addr[15:12] == IndSpace)
          && (regs.req_addr[11:6] == fabric_port);
      regs.rsp_valid <= reg_hit;
      regs.rsp_error <= reg_hit && (reg_write || (int'(reg_item) >= Counters));
      regs.rsp_rdata <= (reg_hit && !reg_write && (int'(reg_item) < Counters)) ? counter_value : '0;
    end
  end

  always_ff @(posedge clk) begin
    reg_write <= regs.req_write;
    reg_item  <= regs.req_addr[ItemWidth-1:0];
  end

  logic unused_regs;
  assign unused_regs = ^regs.req_wdata;

endmodule
