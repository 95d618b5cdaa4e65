bind akm_fabric akm_fault_bfm #(
    .N(N),
    .M(M),
    .K(K),
    .ImCapacity(ImCapacity)
) u_fault_bfm (
    .clk  (clk),
    .rst_n(rst_n)
);
