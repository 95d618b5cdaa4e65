module akm_reg_fanout #(
    parameter int Slaves = 2
) (
    akm_reg_if.slave  upstream,
    akm_reg_if.master downstream[Slaves]
);
  import akm_pkg::*;

  logic [Slaves-1:0]                   slave_valid;
  logic [Slaves-1:0]                   slave_error;
  logic [Slaves-1:0][IndDataWidth-1:0] slave_rdata;

  // request broadcast, response merge
  for (genvar index = 0; index < Slaves; index++) begin : g_slave
    assign downstream[index].req_valid = upstream.req_valid;
    assign downstream[index].req_write = upstream.req_write;
    assign downstream[index].req_addr  = upstream.req_addr;
    assign downstream[index].req_wdata = upstream.req_wdata;
    assign slave_valid[index] = downstream[index].rsp_valid;
    assign slave_error[index] = downstream[index].rsp_error;
    assign slave_rdata[index] = downstream[index].rsp_rdata;
  end

  always_comb begin
    upstream.rsp_rdata = '0;
    for (int index = 0; index < Slaves; index++) begin
      upstream.rsp_rdata = upstream.rsp_rdata | slave_rdata[index];
    end
  end

  assign upstream.rsp_valid = |slave_valid;
  assign upstream.rsp_error = |slave_error;

endmodule
