interface akm_credit_if;
  import akm_pkg::*;

  credit_msg_t message;

  modport om(output message);
  modport im(input message);
endinterface
