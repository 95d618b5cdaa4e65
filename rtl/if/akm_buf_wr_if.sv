interface akm_buf_wr_if #(
    parameter int QueueWidth = 6,
    parameter int TagWidth = 1
);
  import akm_pkg::*;

  logic                  valid;
  logic                  first;
  logic [QueueWidth-1:0] queue;
  logic [BeatWidth-1:0]  data;
  logic                  bad;
  logic [TagWidth-1:0]   tag;
  logic                  reserve;
  logic                  reserve_ready;

  modport writer(output valid, output first, output queue, output data, output bad, output tag,
                 output reserve, input reserve_ready);
  modport buffer(input valid, input first, input queue, input data, input bad, input tag,
                 input reserve, output reserve_ready);
endinterface
