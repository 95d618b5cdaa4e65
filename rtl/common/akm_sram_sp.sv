module akm_sram_sp #(
    parameter  int Depth        = 256,
    parameter  int Width        = 288,
    localparam int AddressWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write,
    input  logic [AddressWidth-1:0] address,
    input  logic [       Width-1:0] write_data,
    output logic [       Width-1:0] read_data
);

  // tiling
  localparam int FlopLimit = 4096;
  localparam bit UseMacros = (Depth * Width > FlopLimit);
  localparam int MacroDepth = (Depth <= 64) ? 64 : 256;
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Pairs = UseMacros ? (Depth + MacroDepth - 1) / MacroDepth : 1;
  localparam int PairWidth = (Pairs > 1) ? $clog2(Pairs) : 1;
  localparam int WideWidth = 256;
  localparam int NarrowWidth = (MacroDepth == 64) ? 28 : 32;
  localparam int WideCount = UseMacros ? Width / WideWidth : 0;
  localparam int NarrowCount = UseMacros ? (Width - WideCount * WideWidth) / NarrowWidth : 0;
  localparam int FlopBase = WideCount * WideWidth + NarrowCount * NarrowWidth;
  localparam int FlopWidth = Width - FlopBase;
  localparam int MacroWidth = (FlopBase > 0) ? FlopBase : 1;

  if (FlopWidth * Depth > FlopLimit) begin : gen_flop_error
    $error("akm_sram_sp: flop part over the flop limit");
  end
  if (FlopWidth > 0 && Pairs > 1) begin : gen_pair_error
    $error("akm_sram_sp: flop columns beside more than one macro pair");
  end

  logic                         macro_write;
  logic [MacroAddressWidth-1:0] macro_address;
  logic [            Pairs-1:0] pair_enable;
  logic [            Pairs-1:0] pair_select;
  logic [       MacroWidth-1:0] pair_data    [Pairs];
  logic [       MacroWidth-1:0] macro_data;

  assign macro_write   = write;
  assign macro_address = MacroAddressWidth'(address);

  // macro pair of the row
  if (Pairs > 1) begin : gen_pair_decode
    logic [PairWidth-1:0] pair_index;
    logic [    Pairs-1:0] pair_hit;

    assign pair_index = address[AddressWidth-1:MacroAddressWidth];

    for (genvar pair = 0; pair < Pairs; pair++) begin : gen_hit
      assign pair_hit[pair] = (pair_index == PairWidth'(pair));
    end

    assign pair_enable = enable ? pair_hit : '0;

    // The one-hot select is taken at the read edge, together with the macro
    // address, so the pair merge sits in the same cycle as the macro output
    // and adds no stage to the read.
    always_ff @(posedge clk) begin
      if (enable && !write) pair_select <= pair_hit;
    end
  end else begin : gen_single_pair
    assign pair_enable = enable;
    assign pair_select = 1'b1;
  end

  // macro columns
  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_pair
    for (genvar index = 0; index < WideCount; index++) begin : gen_wide
      localparam int Base = index * WideWidth;
      if (MacroDepth == 256) begin : gen_macro
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (pair_enable[pair]),
            .we_in  (macro_write),
            .addr_in(macro_address),
            .wd_in  (write_data[Base+:WideWidth]),
            .rd_out (pair_data[pair][Base+:WideWidth])
        );
      end else begin : gen_macro
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (pair_enable[pair]),
            .we_in  (macro_write),
            .addr_in(macro_address),
            .wd_in  (write_data[Base+:WideWidth]),
            .rd_out (pair_data[pair][Base+:WideWidth])
        );
      end
    end

    for (genvar index = 0; index < NarrowCount; index++) begin : gen_narrow
      localparam int Base = WideCount * WideWidth + index * NarrowWidth;
      if (MacroDepth == 256) begin : gen_macro
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (pair_enable[pair]),
            .we_in  (macro_write),
            .addr_in(macro_address),
            .wd_in  (write_data[Base+:NarrowWidth]),
            .rd_out (pair_data[pair][Base+:NarrowWidth])
        );
      end else begin : gen_macro
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (pair_enable[pair]),
            .we_in  (macro_write),
            .addr_in(macro_address),
            .wd_in  (write_data[Base+:NarrowWidth]),
            .rd_out (pair_data[pair][Base+:NarrowWidth])
        );
      end
    end

    if (FlopBase == 0) begin : gen_no_macro
      assign pair_data[pair] = '0;
    end
  end

  always_comb begin
    macro_data = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      macro_data |= pair_data[pair] & {MacroWidth{pair_select[pair]}};
    end
  end

  if (FlopBase > 0) begin : gen_macro_data
    assign read_data[FlopBase-1:0] = macro_data[FlopBase-1:0];
  end else begin : gen_no_macro_data
    logic unused_macro;

    assign unused_macro = ^{macro_data, pair_enable, macro_write, macro_address};
  end

  // flop columns
  if (FlopWidth > 0) begin : gen_flops
    logic [FlopWidth-1:0] memory     [Depth];
    logic [FlopWidth-1:0] read_value;

    always_ff @(posedge clk) begin
      if (enable && write) memory[address] <= write_data[FlopBase+:FlopWidth];
      if (enable && !write) read_value <= memory[address];
    end

    assign read_data[FlopBase+:FlopWidth] = read_value;
  end

endmodule
