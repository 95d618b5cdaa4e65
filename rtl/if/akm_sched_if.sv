interface akm_sched_if;
  import akm_pkg::*;

  request_t request;
  grant_t   grant;
  accept_t  accept;

  modport im(output request, output accept, input grant);
  modport cm(input request, input accept, output grant);
  modport monitor(input request, input accept, input grant);
endinterface
