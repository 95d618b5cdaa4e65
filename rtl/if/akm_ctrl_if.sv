interface akm_ctrl_if;
  import akm_pkg::*;

  ctrl_t ctrl;

  modport master(output ctrl);
  modport unit(input ctrl);
endinterface
