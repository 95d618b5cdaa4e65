module akm_mask_cover
  import akm_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [MaxModules-1:0] software_mask,
    input logic [MaxModules-1:0] auto_mask,
    input logic                  mask_update,
    input logic [MaxModules-1:0] mask_value,
    input logic                  cm_masked,
    input logic                  threshold_crossed
);

  localparam int MaskCountWidth = $clog2(MaxModules + 1);

  typedef enum logic [1:0] {
    SourceSoftware = 2'd0,
    SourceAuto     = 2'd1,
    SourceBoth     = 2'd2
  } source_e;

  typedef enum logic {
    ChangeMask   = 1'b0,
    ChangeUnmask = 1'b1
  } change_e;

  logic    [    MaxModules-1:0] sent_value;
  source_e                      mask_source;
  change_e                      mask_change;
  logic                         masked;
  logic    [MaskCountWidth-1:0] masked_count;

  // the value of the previous broadcast, to tell a mask from an unmask
  always_ff @(posedge clk) begin
    if (rst) sent_value <= '0;
    else if (mask_update) sent_value <= mask_value;
  end

  assign masked       = (mask_value != '0);
  assign masked_count = MaskCountWidth'($countones(mask_value));

  always_comb begin
    if (auto_mask == '0) mask_source = SourceSoftware;
    else if (software_mask == '0) mask_source = SourceAuto;
    else mask_source = SourceBoth;

    mask_change = ((mask_value & ~sent_value) != '0) ? ChangeMask : ChangeUnmask;
  end

  covergroup cg_mask @(posedge clk);
    option.per_instance = 0;

    masked_modules: coverpoint masked_count iff (!rst && mask_update) {
      bins none = {0}; bins one = {1}; bins several = {[2 : MaxModules]};
    }

    source: coverpoint mask_source iff (!rst && mask_update && masked) {
      bins software = {SourceSoftware}; bins auto = {SourceAuto}; bins both = {SourceBoth};
    }

    change: coverpoint mask_change iff (!rst && mask_update) {
      bins mask = {ChangeMask}; bins unmask = {ChangeUnmask};
    }
  endgroup

  covergroup cg_auto_mask @(posedge clk);
    option.per_instance = 0;

    auto_masked: coverpoint cm_masked iff (!rst) {bins seen = {1'b1};}

    threshold_only: coverpoint threshold_crossed iff (!rst) {bins seen = {1'b1};}
  endgroup

  cg_mask mask_cover = new();
  cg_auto_mask auto_mask_cover = new();

endmodule
