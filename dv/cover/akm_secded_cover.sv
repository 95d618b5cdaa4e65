module akm_secded_cover
  import akm_pkg::*;
#(
    parameter int Readers = 8,
    parameter bit OutputMode = 1'b0,
    localparam int SbeWidth = $clog2(EccWords + 1),
    localparam int ReadersWidth = $clog2(Readers + 1)
) (
    input logic clk,
    input logic rst,

    input logic [SbeWidth-1:0] sbe_count[Readers],
    input logic [ Readers-1:0] dbe_cell
);

  typedef enum logic [1:0] {
    EccClean        = 2'd0,
    EccOneWord      = 2'd1,
    EccSeveralWords = 2'd2,
    EccUncorrected  = 2'd3
  } ecc_event_e;

  ecc_event_e worst_event;
  logic [ReadersWidth-1:0] readers_hit;

  // worst event over the readers of the cycle
  always_comb begin
    worst_event = EccClean;
    readers_hit = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      if (dbe_cell[reader]) worst_event = EccUncorrected;
      else if (sbe_count[reader] > SbeWidth'(1) && worst_event != EccUncorrected)
        worst_event = EccSeveralWords;
      else if (sbe_count[reader] == SbeWidth'(1) && worst_event == EccClean)
        worst_event = EccOneWord;
      if (dbe_cell[reader] || sbe_count[reader] != '0) readers_hit = readers_hit + 1'b1;
    end
  end

  covergroup cg_secded with function sample (
      bit output_mode, ecc_event_e event_kind, logic [ReadersWidth-1:0] readers_count
  );
    option.per_instance = 0;

    buffer: coverpoint output_mode {bins input_module = {1'b0}; bins output_module = {1'b1};}

    ecc_event: coverpoint event_kind {
      bins one_word = {EccOneWord};
      bins several_words = {EccSeveralWords};
      bins uncorrected = {EccUncorrected};
    }

    readers: coverpoint readers_count {bins one = {1}; bins several = {[2 : Readers]};}

    buffer_x_event: cross buffer, ecc_event;
  endgroup

  cg_secded secded_cover = new();

  // the group takes its values as arguments, because the coverage build binds the signals
  // that a clocked group reads to the first instance of each module specialization
  always @(posedge clk) begin
    if (!rst && worst_event != EccClean) begin
      secded_cover.sample(OutputMode, worst_event, readers_hit);
    end
  end

endmodule
