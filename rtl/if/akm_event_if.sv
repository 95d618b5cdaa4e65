interface akm_event_if;
  import akm_pkg::*;

  logic                       valid;
  event_t                     event_info;
  logic    [DroppedWidth-1:0] dropped;
  charge_t [  MaxModules-1:0] charge;

  modport source(output valid, output event_info, output dropped, output charge);
  modport sink(input valid, input event_info, input dropped, input charge);
endinterface
