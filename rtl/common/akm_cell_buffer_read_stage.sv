module akm_cell_buffer_read_stage
  import akm_pkg::*;
#(
    parameter  int TagWidth   = 1,
    parameter  int CellWidth  = 9,
    localparam int BankWidth  = $clog2(Banks),
    localparam int CountWidth = $clog2(EccWords + 1)
) (
    input  logic                     clk,
    input  logic                     rst,
    // bank outputs, valid in the cycle after the read
    input  logic [BankWordWidth-1:0] bank_data   [Banks],
    // the beat read in the previous cycle
    input  logic                     read_valid,
    input  logic                     read_phantom,
    input  logic                     read_first,
    input  logic                     read_last,
    input  logic [    BankWidth-1:0] read_bank,
    input  logic [    CellWidth-1:0] read_cell,
    input  logic                     cell_bad,
    input  logic [     TagWidth-1:0] cell_tag,
    // read port outputs
    output logic                     out_valid,
    output logic                     out_first,
    output logic                     out_last,
    output logic [    BeatWidth-1:0] out_data,
    output logic                     out_bad,
    output logic [     TagWidth-1:0] out_tag,
    // ecc results of the beat on the port
    output logic [   CountWidth-1:0] sbe_count,
    output logic                     dbe_cell,
    output logic [    CellWidth-1:0] out_cell
);

  logic [BankWordWidth-1:0] word;
  logic [    BeatWidth-1:0] corrected_data;
  logic [     EccWords-1:0] corrected;
  logic [     EccWords-1:0] uncorrectable;
  logic                     decode_valid;
  logic                     dbe_now;
  logic                     dbe_seen;
  logic                     dbe_seen_next;
  logic [   CountWidth-1:0] corrected_count;

  assign word = bank_data[read_bank];

  akm_secded_dec u_decoder (
      .word         (word),
      .data         (corrected_data),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  assign decode_valid  = read_valid && !read_phantom;
  assign dbe_now       = decode_valid && (uncorrectable != '0);
  assign dbe_seen_next = (dbe_seen && !read_first) || dbe_now;

  always_comb begin
    corrected_count = '0;
    for (int code = 0; code < EccWords; code++) begin
      corrected_count += CountWidth'(corrected[code]);
    end
  end

  // uncorrectable words stick to the rest of the cell
  always_ff @(posedge clk) begin
    if (rst) dbe_seen <= 1'b0;
    else if (read_valid) dbe_seen <= dbe_seen_next;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
      out_data  <= '0;
      out_bad   <= 1'b0;
      out_tag   <= '0;
      sbe_count <= '0;
      dbe_cell  <= 1'b0;
      out_cell  <= '0;
    end else begin
      out_valid <= read_valid;
      out_first <= read_valid && read_first;
      out_last  <= read_valid && read_last;
      out_data  <= decode_valid ? corrected_data : '0;
      out_bad   <= read_valid && (read_phantom || cell_bad || dbe_seen_next);
      out_tag   <= (decode_valid && read_first) ? cell_tag : '0;
      sbe_count <= decode_valid ? corrected_count : '0;
      dbe_cell  <= dbe_now && !(dbe_seen && !read_first);
      out_cell  <= read_cell;
    end
  end

endmodule
