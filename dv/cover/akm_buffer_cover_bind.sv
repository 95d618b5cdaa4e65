bind akm_cell_buffer akm_secded_cover #(
    .Readers   (Readers),
    .OutputMode(OutputMode)
) u_secded_cover (
    .clk      (clk),
    .rst      (rst),
    .sbe_count(sbe_count),
    .dbe_cell (dbe_cell)
);
