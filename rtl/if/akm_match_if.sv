interface akm_match_if #(
    parameter int Queues = 64,
    parameter int Links = 8
);
  import akm_pkg::*;

  logic [Queues-1:0]              eligible;
  logic [Links-1:0]               link_enable;
  logic [IterationWidth-1:0]      iterations_minus_one;
  logic [Links-1:0]               match_valid;
  logic [Links-1:0][VoqWidth-1:0] match_voq;
  logic [Queues-1:0]              voq_matched;
  logic [Links-1:0]               grant_ok;
  logic [Links-1:0][VoqWidth-1:0] grant_voq;

  modport manager(output eligible, output link_enable, output iterations_minus_one,
                  output grant_ok, output grant_voq,
                  input match_valid, input match_voq, input voq_matched);
  modport matcher(input eligible, input link_enable, input iterations_minus_one,
                  input grant_ok, input grant_voq,
                  output match_valid, output match_voq, output voq_matched);
endinterface
