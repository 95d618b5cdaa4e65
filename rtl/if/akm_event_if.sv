interface akm_event_if;
  import akm_pkg::*;

  logic   valid;
  event_t event_info;

  modport source(output valid, output event_info);
  modport sink(input valid, input event_info);
endinterface
