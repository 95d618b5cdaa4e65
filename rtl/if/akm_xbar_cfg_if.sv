interface akm_xbar_cfg_if #(
    parameter int Outputs = 8
);
  import akm_pkg::*;

  logic [Outputs-1:0]                  valid;
  logic [Outputs-1:0][ModuleWidth-1:0] select;

  modport arbiter(output valid, output select);
  modport crossbar(input valid, input select);
endinterface
