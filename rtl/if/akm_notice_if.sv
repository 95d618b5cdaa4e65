interface akm_notice_if #(
    parameter int Links = 8
);
  import akm_pkg::*;

  logic [Links-1:0]                valid;
  logic [Links-1:0][PortWidth-1:0] port;
  logic                            parity;

  modport im(output valid, output port, output parity);
  modport om(input valid, input port, input parity);
endinterface
