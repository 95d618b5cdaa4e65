module akm_secded_dec
  import akm_pkg::*;
  import akm_secded_pkg::*;
(
    input  logic [BankWordWidth-1:0] word,
    output logic [    BeatWidth-1:0] data,
    output logic [     EccWords-1:0] corrected,
    output logic [     EccWords-1:0] uncorrectable
);

  localparam int CodeWidth = SecdedDataWidth + SecdedCheckWidth;

  for (genvar code = 0; code < EccWords; code++) begin : gen_code
    logic [ SecdedDataWidth-1:0] code_data;
    logic [SecdedCheckWidth-1:0] code_check;
    logic [SecdedCheckWidth-1:0] syndrome;
    logic [ SecdedDataWidth-1:0] flip;
    logic                        check_bit_error;

    assign code_data  = word[code*CodeWidth+:SecdedDataWidth];
    assign code_check = word[code*CodeWidth+SecdedDataWidth+:SecdedCheckWidth];

    always_comb begin
      syndrome = code_check;
      for (int bit_index = 0; bit_index < SecdedDataWidth; bit_index++) begin
        syndrome ^= SecdedColumn[bit_index] & {SecdedCheckWidth{code_data[bit_index]}};
      end
    end

    always_comb begin
      for (int bit_index = 0; bit_index < SecdedDataWidth; bit_index++) begin
        flip[bit_index] = (syndrome == SecdedColumn[bit_index]);
      end
    end

    always_comb begin
      check_bit_error = 1'b0;
      for (int check_index = 0; check_index < SecdedCheckWidth; check_index++) begin
        check_bit_error |= (syndrome == SecdedCheckWidth'(1 << check_index));
      end
    end

    assign data[code*SecdedDataWidth+:SecdedDataWidth] = code_data ^ flip;
    assign corrected[code] = (|flip) | check_bit_error;
    assign uncorrectable[code] = (syndrome != '0) & ~corrected[code];
  end

endmodule
