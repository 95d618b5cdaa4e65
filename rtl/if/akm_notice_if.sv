// default for an IM or OM built alone, whose notice ports are top ports
`ifndef AKM_NOTICE_LINKS
`define AKM_NOTICE_LINKS 8
`endif

interface akm_notice_if #(
    parameter int Links = `AKM_NOTICE_LINKS
);
  import akm_pkg::*;

  logic [Links-1:0]                valid;
  logic [Links-1:0][PortWidth-1:0] port;
  logic                            parity;

  modport im(output valid, output port, output parity);
  modport om(input valid, input port, input parity);
endinterface
