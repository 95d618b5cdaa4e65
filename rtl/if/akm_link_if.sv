interface akm_link_if;
  import akm_pkg::*;

  logic [BeatWidth-1:0] data;
  link_side_t           side;

  modport tx(output data, output side);
  modport rx(input data, input side);
endinterface
