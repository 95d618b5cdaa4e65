interface akm_reg_if;
  import akm_pkg::*;

  logic                    req_valid;
  logic                    req_write;
  logic [IndAddrWidth-1:0] req_addr;
  logic [IndDataWidth-1:0] req_wdata;
  logic                    rsp_valid;
  logic [IndDataWidth-1:0] rsp_rdata;
  logic                    rsp_error;

  modport master(output req_valid, output req_write, output req_addr, output req_wdata,
                 input rsp_valid, input rsp_rdata, input rsp_error);
  modport slave(input req_valid, input req_write, input req_addr, input req_wdata,
                output rsp_valid, output rsp_rdata, output rsp_error);
endinterface
