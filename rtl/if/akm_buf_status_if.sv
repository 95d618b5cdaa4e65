interface akm_buf_status_if #(
    parameter int RowWidth = 8
);
  logic [RowWidth:0] free_rows_min;

  modport buffer(output free_rows_min);
  modport monitor(input free_rows_min);
endinterface
