interface akm_admit_if #(
    parameter int Queues = 64
);
  import akm_pkg::*;

  logic                valid;
  logic [VoqWidth-1:0] voq;
  logic [Queues-1:0]   blocked;

  modport port(output valid, output voq, input blocked);
  modport manager(input valid, input voq, output blocked);
endinterface
