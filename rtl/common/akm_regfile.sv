module akm_regfile #(
    parameter  int Depth        = 128,
    parameter  int Width        = 16,
    localparam int AddressWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                    clk,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       Width-1:0] read_data,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       Width-1:0] write_data
);

  // tiling
  localparam int FlopLimit = 4096;
  localparam bit UseMacros = (Depth * Width > FlopLimit);
  localparam int MacroRows = 128;
  localparam int MacroRowWidth = 7;
  localparam int MacroWidth = 64;
  localparam int Fields = (Width <= 8) ? 8 : (Width <= 16) ? 4 : (Width <= 32) ? 2 : 1;
  localparam int FieldWidth = (Fields > 1) ? $clog2(Fields) : 1;
  localparam int FieldBits = (Fields > 1) ? FieldWidth : 0;
  localparam int Words = (Depth + Fields - 1) / Fields;
  localparam int Macros = (Words + MacroRows - 1) / MacroRows;
  localparam int MacroIndexWidth = (Macros > 1) ? $clog2(Macros) : 1;

  if (Width > MacroWidth) begin : gen_width_error
    $error("akm_regfile: words wider than the macro");
  end

  if (!UseMacros) begin : gen_flops
    logic [Width-1:0] memory[Depth];

    always_ff @(posedge clk) begin
      if (write_enable) memory[write_address] <= write_data;
      if (read_enable) read_data <= memory[read_address];
    end
  end else begin : gen_macros
    logic [        Fields-1:0] write_field;
    logic [        Fields-1:0] read_field;
    logic [        Fields-1:0] field_select;
    logic [        Macros-1:0] write_macro;
    logic [        Macros-1:0] read_macro;
    logic [        Macros-1:0] macro_select;
    logic [ MacroRowWidth-1:0] write_row;
    logic [ MacroRowWidth-1:0] read_row;
    logic [    MacroWidth-1:0] write_word;
    logic [    MacroWidth-1:0] write_mask;
    logic [    MacroWidth-1:0] macro_data  [Macros];
    logic [    MacroWidth-1:0] read_word;

    // address split: field within the word, macro row, macro
    if (Fields > 1) begin : gen_field
      for (genvar field = 0; field < Fields; field++) begin : gen_decode
        assign write_field[field] = (write_address[FieldWidth-1:0] == FieldWidth'(field));
        assign read_field[field]  = (read_address[FieldWidth-1:0] == FieldWidth'(field));
      end
    end else begin : gen_single_field
      assign write_field = 1'b1;
      assign read_field  = 1'b1;
    end

    assign write_row = MacroRowWidth'(write_address >> FieldBits);
    assign read_row  = MacroRowWidth'(read_address >> FieldBits);

    if (Macros > 1) begin : gen_macro_index
      logic [MacroIndexWidth-1:0] write_index;
      logic [MacroIndexWidth-1:0] read_index;

      assign write_index = MacroIndexWidth'(write_address >> (FieldBits + MacroRowWidth));
      assign read_index  = MacroIndexWidth'(read_address >> (FieldBits + MacroRowWidth));

      for (genvar index = 0; index < Macros; index++) begin : gen_decode
        assign write_macro[index] = (write_index == MacroIndexWidth'(index));
        assign read_macro[index]  = (read_index == MacroIndexWidth'(index));
      end
    end else begin : gen_single_macro
      assign write_macro = 1'b1;
      assign read_macro  = 1'b1;
    end

    // The write mask keeps the other fields of the row, so one entry is
    // written without reading its row first.
    always_comb begin
      write_word = '0;
      write_mask = '0;
      for (int field = 0; field < Fields; field++) begin
        write_word[field*Width+:Width] = write_data;
        write_mask[field*Width+:Width] = {Width{write_field[field]}};
      end
    end

    for (genvar index = 0; index < Macros; index++) begin : gen_macro
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_enable && read_macro[index]),
          .raddr_in (read_row),
          .rdata_out(macro_data[index]),
          .wen_in   (write_enable && write_macro[index]),
          .waddr_in (write_row),
          .wdata_in (write_word),
          .wmask_in (write_mask)
      );
    end

    // output selects, taken at the read edge like the macro address
    always_ff @(posedge clk) begin
      if (read_enable) begin
        macro_select <= read_macro;
        field_select <= read_field;
      end
    end

    always_comb begin
      read_word = '0;
      for (int index = 0; index < Macros; index++) begin
        read_word |= macro_data[index] & {MacroWidth{macro_select[index]}};
      end
    end

    always_comb begin
      read_data = '0;
      for (int field = 0; field < Fields; field++) begin
        read_data |= read_word[field*Width+:Width] & {Width{field_select[field]}};
      end
    end
  end

endmodule
