interface akm_credit_event_if;
  import akm_pkg::*;

  logic                   valid;
  logic [PortWidth-1:0]   port;
  logic [ModuleWidth-1:0] source_module;

  modport producer(output valid, output port, output source_module);
  modport consumer(input valid, input port, input source_module);
endinterface
