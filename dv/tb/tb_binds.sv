bind akm_fabric akm_fabric_checker #(
    .N(N),
    .M(M),
    .K(K)
) u_fabric_checker (.*);
