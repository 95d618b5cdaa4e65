interface akm_buf_rd_if #(
    parameter int QueueWidth = 6,
    parameter int TagWidth = 1
);
  import akm_pkg::*;

  logic                  request;
  logic [QueueWidth-1:0] queue;
  logic                  grant;
  logic                  valid;
  logic                  first;
  logic                  last;
  logic [BeatWidth-1:0]  data;
  logic                  bad;
  logic [TagWidth-1:0]   tag;

  modport reader(output request, output queue, input grant,
                 input valid, input first, input last, input data, input bad, input tag);
  modport requester(output request, output queue, input grant);
  modport consumer(input valid, input first, input last, input data, input bad, input tag);
  modport buffer(input request, input queue, output grant,
                 output valid, output first, output last, output data, output bad, output tag);
endinterface
