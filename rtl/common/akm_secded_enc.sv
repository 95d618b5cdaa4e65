module akm_secded_enc
  import akm_pkg::*;
  import akm_secded_pkg::*;
(
    input  logic [    BeatWidth-1:0] data,
    output logic [BankWordWidth-1:0] word
);

  localparam int CodeWidth = SecdedDataWidth + SecdedCheckWidth;

  for (genvar code = 0; code < EccWords; code++) begin : gen_code
    logic [ SecdedDataWidth-1:0] code_data;
    logic [SecdedCheckWidth-1:0] check;

    assign code_data = data[code*SecdedDataWidth+:SecdedDataWidth];

    always_comb begin
      check = '0;
      for (int bit_index = 0; bit_index < SecdedDataWidth; bit_index++) begin
        check ^= SecdedColumn[bit_index] & {SecdedCheckWidth{code_data[bit_index]}};
      end
    end

    assign word[code*CodeWidth+:CodeWidth] = {check, code_data};
  end

endmodule
