module akm_fault_masking
  import akm_pkg::*;
#(
    parameter  int Modules            = 8,
    parameter  int Links              = 8,
    parameter  int Sources            = Modules + Links + Modules,
    localparam int LinkThresholdWidth = 16,
    localparam int AutoLimitWidth     = 4,
    localparam int CounterWidth       = 32
) (
    input logic clk,
    input logic rst,

    input logic [SlotWidth-1:0] slot_number,
    input logic                 slot_last,

    input charge_t [Sources-1:0][MaxModules-1:0] lane_charge,

    input  logic [        MaxModules-1:0] software_mask,
    input  logic [        MaxModules-1:0] auto_mask_clear,
    input  logic [LinkThresholdWidth-1:0] link_threshold,
    input  logic [    AutoLimitWidth-1:0] auto_mask_limit,
    output logic [        MaxModules-1:0] auto_mask,
    output logic [        MaxModules-1:0] effective_mask,
    output logic                          mask_update,
    output logic [        MaxModules-1:0] mask_value,
    output logic                          cm_masked,
    output logic                          threshold_crossed,

    output logic   own_valid,
    output event_t own_info,

    input  logic        [       ModuleWidth-1:0] read_cm,
    input  logic        [       ModuleWidth-1:0] read_om,
    input  link_error_e                          read_kind,
    output logic        [      CounterWidth-1:0] read_link_count,
    output logic        [LinkThresholdWidth-1:0] read_mask_count
);

  localparam int OmLane = Modules + Links;
  localparam int MaskCountWidth = LinkThresholdWidth;
  localparam int ChargeSumWidth = $clog2(2 * Sources * ((1 << ChargeWidth) - 1) + 1);
  localparam int KindWidth = $bits(link_error_e);

  typedef logic [CounterWidth-1:0] counter_t;

  logic [MaxModules-1:0]                                      clear_cm;
  logic [MaxModules-1:0]                                      effective_previous;

  // charges of every lane, registered per cm and per link
  logic [     Links-1:0][ChargeSumWidth-1:0]                  charge_next;
  logic [     Links-1:0][ChargeSumWidth-1:0]                  charge;
  logic [   Modules-1:0][         Links-1:0][  KindWidth-1:0] link_kind;
  logic [   Modules-1:0][         Links-1:0][ChargeWidth-1:0] link_errors;

  always_comb begin
    for (int cm = 0; cm < Links; cm++) begin
      charge_next[cm] = '0;
      for (int lane = 0; lane < Sources; lane++) begin
        charge_next[cm] = charge_next[cm] + ChargeSumWidth'(lane_charge[lane][cm].message)
            + ChargeSumWidth'(lane_charge[lane][cm].link);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      charge      <= '0;
      link_kind   <= '0;
      link_errors <= '0;
    end else begin
      charge <= charge_next;
      for (int om = 0; om < Modules; om++) begin
        for (int cm = 0; cm < Links; cm++) begin
          link_kind[om][cm]   <= lane_charge[OmLane+om][cm].link_kind;
          link_errors[om][cm] <= lane_charge[OmLane+om][cm].link;
        end
      end
    end
  end

  // link error counts, one adder per link as a receiver raises one kind per cycle
  counter_t [Modules-1:0][Links-1:0][LinkErrorKinds-1:0] link_count;
  counter_t [Modules-1:0][Links-1:0]                     link_count_next;

  always_comb begin
    for (int om = 0; om < Modules; om++) begin
      for (int cm = 0; cm < Links; cm++) begin
        link_count_next[om][cm] = link_count[om][cm][link_kind[om][cm]]
            + CounterWidth'(link_errors[om][cm]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      link_count <= '0;
    end else begin
      for (int om = 0; om < Modules; om++) begin
        for (int cm = 0; cm < Links; cm++) begin
          for (int kind = 0; kind < LinkErrorKinds; kind++) begin
            if (clear_cm[cm]) begin
              link_count[om][cm][kind] <= '0;
            end else if ((link_errors[om][cm] != '0) && (int'(link_kind[om][cm]) == kind)) begin
              link_count[om][cm][kind] <= link_count_next[om][cm];
            end
          end
        end
      end
    end
  end

  // masking counts saturate, so a crossing is never missed by a wrap
  logic [Links-1:0][MaskCountWidth-1:0] mask_count;
  logic [Links-1:0][  MaskCountWidth:0] mask_sum;

  always_comb begin
    for (int cm = 0; cm < Links; cm++) begin
      mask_sum[cm] = {1'b0, mask_count[cm]} + (MaskCountWidth + 1)'(charge[cm]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mask_count <= '0;
    end else begin
      for (int cm = 0; cm < Links; cm++) begin
        if (clear_cm[cm]) begin
          mask_count[cm] <= '0;
        end else if (mask_sum[cm][MaskCountWidth]) begin
          mask_count[cm] <= '1;
        end else begin
          mask_count[cm] <= mask_sum[cm][MaskCountWidth-1:0];
        end
      end
    end
  end

  // threshold crossings, decided in the cycle they occur, one per cycle in cm order
  logic [         Links-1:0] crossed;
  logic [         Links-1:0] cross_pending;
  logic [         Links-1:0] cross_new;
  logic [         Links-1:0] cross_waiting;
  logic                      serve_valid;
  logic [   ModuleWidth-1:0] serve_cm;
  logic [AutoLimitWidth-1:0] auto_count;
  logic                      serve_masks;

  always_comb begin
    for (int cm = 0; cm < Links; cm++) begin
      cross_new[cm] = !crossed[cm] && !clear_cm[cm] && (link_threshold != '0)
          && (mask_count[cm] >= link_threshold);
    end
    cross_waiting = (cross_pending | cross_new) & ~clear_cm[Links-1:0];
    serve_valid = 1'b0;
    serve_cm    = '0;
    for (int cm = Links - 1; cm >= 0; cm--) begin
      if (cross_waiting[cm]) begin
        serve_valid = 1'b1;
        serve_cm    = ModuleWidth'(cm);
      end
    end
    auto_count = '0;
    for (int cm = 0; cm < Links; cm++) begin
      auto_count = auto_count + AutoLimitWidth'(auto_mask[cm]);
    end
    serve_masks = serve_valid && !effective_mask[serve_cm] && (auto_count < auto_mask_limit);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      crossed            <= '0;
      cross_pending      <= '0;
      auto_mask          <= '0;
      effective_previous <= '0;
      own_valid          <= 1'b0;
      own_info           <= '0;
      cm_masked          <= 1'b0;
      threshold_crossed  <= 1'b0;
    end else begin
      effective_previous <= effective_mask;
      crossed            <= (crossed | cross_new) & ~clear_cm[Links-1:0];
      cross_pending      <= cross_waiting & ~(serve_valid ? Links'(1) << serve_cm : '0);
      auto_mask          <= auto_mask & ~auto_mask_clear;
      if (serve_masks) auto_mask[serve_cm] <= 1'b1;

      own_valid         <= serve_valid;
      cm_masked         <= serve_masks;
      threshold_crossed <= serve_valid && !serve_masks;
      own_info          <= '0;
      if (serve_valid) begin
        own_info.code     <= serve_masks ? EvCmMaskAuto : EvCmThreshold;
        own_info.location <= EventLocationWidth'(serve_cm);
        own_info.detail   <= EventDetailWidth'(mask_count[serve_cm]);
        own_info.slot     <= slot_number;
      end
    end
  end

  // only the cms of the build can be masked, and a falling bit clears that cm
  assign effective_mask = (software_mask | auto_mask) & MaxModules'((1 << Links) - 1);
  assign clear_cm = effective_previous & ~effective_mask;

  // mask broadcast, at most one per slot, counting one raised in cycle 0 for a change of cycle 7
  logic mask_sent;
  logic mask_send;

  assign mask_send = (effective_mask != mask_value) && (slot_last || !(mask_sent || mask_update));

  always_ff @(posedge clk) begin
    if (rst) begin
      mask_update <= 1'b0;
      mask_value  <= '0;
      mask_sent   <= 1'b0;
    end else begin
      mask_update <= mask_send;
      if (mask_send) mask_value <= effective_mask;
      mask_sent <= !slot_last && (mask_sent || mask_update);
    end
  end

  // indirect reads
  always_comb begin
    read_link_count = '0;
    read_mask_count = '0;
    for (int om = 0; om < Modules; om++) begin
      for (int cm = 0; cm < Links; cm++) begin
        if ((int'(read_om) == om) && (int'(read_cm) == cm)) begin
          read_link_count = link_count[om][cm][read_kind];
        end
      end
    end
    for (int cm = 0; cm < Links; cm++) begin
      if (int'(read_cm) == cm) read_mask_count = mask_count[cm];
    end
  end

endmodule
