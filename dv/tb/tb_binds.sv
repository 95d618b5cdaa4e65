bind akm_cell_buffer akm_cell_buffer_checker #(
    .Writers(Writers),
    .Readers(Readers),
    .Queues(Queues),
    .Capacity(Capacity),
    .OutputMode(OutputMode),
    .WriterPhaseOffset(WriterPhaseOffset),
    .ReaderPhaseOffset(ReaderPhaseOffset),
    .TagWidth(TagWidth)
) u_checker (.*);

bind akm_fabric akm_fabric_checker #(
    .N(N),
    .M(M),
    .K(K)
) u_fabric_checker (.*);

bind akm_input_module akm_voq_order_checker #(
    .Modules(Modules),
    .Ports  (Ports),
    .Links  (Links)
) u_voq_order_checker (
    .clk         (clk),
    .rst         (rst),
    .s_axis_tdata(s_axis_tdata),
    .link        (link)
);

bind akm_fabric akm_credit_pair_checker #(
    .N(N),
    .M(M),
    .K(K)
) u_credit_pair_checker (
    .clk(clk),
    .rst(fault_rst)
);
