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
  localparam int WideWidth = 256;
  localparam int NarrowWidth = (MacroDepth == 64) ? 28 : 32;
  localparam int WideCount = UseMacros ? Width / WideWidth : 0;
  localparam int NarrowCount = UseMacros ? (Width - WideCount * WideWidth) / NarrowWidth : 0;
  localparam int FlopBase = WideCount * WideWidth + NarrowCount * NarrowWidth;
  localparam int FlopWidth = Width - FlopBase;

  if (UseMacros && Depth > 256) begin : gen_depth_error
    $error("akm_sram_sp: no macro tiling for a depth over 256");
  end
  if (FlopWidth * Depth > FlopLimit) begin : gen_flop_error
    $error("akm_sram_sp: flop part over the flop limit");
  end

  logic                         macro_write;
  logic                         macro_enable;
  logic [MacroAddressWidth-1:0] macro_address;

  assign macro_enable  = enable;
  assign macro_write   = write;
  assign macro_address = MacroAddressWidth'(address);

  // macro columns
  for (genvar index = 0; index < WideCount; index++) begin : gen_wide
    localparam int Base = index * WideWidth;
    if (MacroDepth == 256) begin : gen_macro
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (macro_enable),
          .we_in  (macro_write),
          .addr_in(macro_address),
          .wd_in  (write_data[Base+:WideWidth]),
          .rd_out (read_data[Base+:WideWidth])
      );
    end else begin : gen_macro
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (macro_enable),
          .we_in  (macro_write),
          .addr_in(macro_address),
          .wd_in  (write_data[Base+:WideWidth]),
          .rd_out (read_data[Base+:WideWidth])
      );
    end
  end

  for (genvar index = 0; index < NarrowCount; index++) begin : gen_narrow
    localparam int Base = WideCount * WideWidth + index * NarrowWidth;
    if (MacroDepth == 256) begin : gen_macro
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (macro_enable),
          .we_in  (macro_write),
          .addr_in(macro_address),
          .wd_in  (write_data[Base+:NarrowWidth]),
          .rd_out (read_data[Base+:NarrowWidth])
      );
    end else begin : gen_macro
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (macro_enable),
          .we_in  (macro_write),
          .addr_in(macro_address),
          .wd_in  (write_data[Base+:NarrowWidth]),
          .rd_out (read_data[Base+:NarrowWidth])
      );
    end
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
