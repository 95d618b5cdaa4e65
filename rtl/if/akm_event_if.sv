interface akm_event_if;
  import akm_pkg::*;

  logic                                  valid;
  event_t                                event_info;
  logic    [           DroppedWidth-1:0] dropped;
  charge_t [             MaxModules-1:0] charge;
  logic    [MaxModules * MaxPorts - 1:0] resync_ports;
  logic                                  resync_module;

  modport source(
      output valid,
      output event_info,
      output dropped,
      output charge,
      output resync_ports,
      output resync_module
  );
  modport sink(
      input valid,
      input event_info,
      input dropped,
      input charge,
      input resync_ports,
      input resync_module
  );
endinterface
