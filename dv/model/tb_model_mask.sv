module tb_model_mask;
  import akm_pkg::*;
  import akm_model_pkg::*;

  localparam int Size = 8;
  localparam int Ports = Size * Size;
  localparam int VoqLimit = 1023;
  localparam int MaskedCentral = Size - 1;
  localparam int BroadcastCycle = 3;
  localparam int MaskDelaySlots = 2;
  localparam int SlotsSettle = 16;
  localparam int SlotsMeasured = 64;
  localparam int FullLoad = 1000;
  localparam real SamplingTolerance = 0.01;
  localparam real KeptShare = real'(Size - 1) / Size;

  // the ideal mask, the fabric's mask rule, and that rule after a CM failure, on the same cells
  localparam int IdealModel = 0;
  localparam int FabricRuleModel = 1;
  localparam int FailedModel = 2;
  localparam int Models = 3;
  // data slots that lose cells up to the boundary, as in the log depth of one failure
  localparam int FailedSlots = 6;
  localparam int WarmupStride = 128;

  akm_fabric_model model[Models];
  int offered_in_slot[int];

  int load;
  int warmup_slots;
  int seeds;
  string scheme_name;
  scheme_e scheme;
  int errors;

  function automatic string model_name(int x);
    case (x)
      IdealModel: return "ideal mask";
      FabricRuleModel: return "fabric rule";
      default: return "failed CM";
    endcase
  endfunction

  function automatic real offered_share(int first_slot);
    longint total;
    total = 0;
    for (int s = first_slot; s < first_slot + SlotsMeasured; s++) begin
      if (offered_in_slot.exists(s)) total += offered_in_slot[s];
    end
    return real'(total) / (real'(Ports) * SlotsMeasured);
  endfunction

  // the ideal mask and the fabric rule dispatch alike until the boundary
  function automatic int differing_links();
    int count;
    count = 0;
    for (int i = 0; i < Size; i++) begin
      for (int r = 0; r < Size; r++) begin
        if (model[IdealModel].dispatch.dispatch_queue[i][r] !=
            model[FabricRuleModel].dispatch.dispatch_queue[i][r]) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  initial begin
    real figure_sum[Models];
    real difference_sum[Models];
    real difference_square_sum[Models];
    int misses[Models];
    longint lost_sum;
    longint peak_sum;
    longint drop_sum;
    int early_differences;
    real spread_sum;
    real spread_square_sum;
    int spread_below;

    if (!$value$plusargs("scheme=%s", scheme_name)) scheme_name = "crrd";
    if (!$value$plusargs("load=%d", load)) load = 800;
    if (!$value$plusargs("warmup=%d", warmup_slots)) warmup_slots = 2000;
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 20;
    case (scheme_name)
      "crrd":   scheme = SchemeCrrd;
      "cmsd":   scheme = SchemeCmsd;
      "crrdog": scheme = SchemeCrrdOg;
      default: begin
        $error("model mask: unknown scheme %s", scheme_name);
        $finish;
      end
    endcase
    errors = 0;
    lost_sum = 0;
    peak_sum = 0;
    drop_sum = 0;
    early_differences = 0;
    spread_sum = 0.0;
    spread_square_sum = 0.0;
    spread_below = 0;
    for (int x = 0; x < Models; x++) begin
      figure_sum[x] = 0.0;
      difference_sum[x] = 0.0;
      difference_square_sum[x] = 0.0;
      misses[x] = 0;
    end

    for (int seed = 1; seed <= seeds; seed++) begin
      int boundary;
      int before_slot;
      real offered;
      real figure[Models];
      void'($urandom(seed));
      offered_in_slot.delete();
      boundary = warmup_slots + MaskDelaySlots;
      before_slot = boundary - FailedSlots;
      for (int x = 0; x < Models; x++) begin
        model[x] = new(Size, Size, Size, scheme, ImCellCapacity, VoqLimit);
        model[x].dispatch.ideal_mask = x == IdealModel;
      end
      model[FailedModel].failed_link = MaskedCentral;
      model[FailedModel].failed_from_slot = before_slot;

      for (int slot = 0; slot < boundary + SlotsSettle + SlotsMeasured + 4; slot++) begin
        for (int slot_cycle = 0; slot_cycle < SlotCycles; slot_cycle++) begin
          longint now;
          now = longint'(slot) * SlotCycles + slot_cycle;
          if (slot_cycle == 0) begin
            for (int p = 0; p < Ports; p++) begin
              int destination;
              if ($urandom_range(FullLoad - 1) >= load) continue;
              destination = $urandom_range(Ports - 1);
              for (int x = 0; x < Models; x++) model[x].offer(p, destination, now);
              if (offered_in_slot.exists(slot)) offered_in_slot[slot]++;
              else offered_in_slot[slot] = 1;
            end
          end
          if (slot == warmup_slots && slot_cycle == BroadcastCycle) begin
            for (int x = 0; x < Models; x++) begin
              model[x].dispatch.control(1'b1, link_mask_t'(1 << MaskedCentral), 1'b0, ResyncPort,
                                        0);
            end
          end
          for (int x = 0; x < Models; x++) model[x].step();
          if (slot_cycle == LastSlotCycle && slot < boundary && differing_links() > 0) begin
            early_differences++;
          end
        end
      end

      // approach to steady state before the mask, shown for the first seed
      if (seed == 1) begin
        for (int first = 0; first + SlotsMeasured <= before_slot; first += WarmupStride) begin
          $display("model mask: seed 1 unmasked, slots %0d to %0d, delivered %0.4f, offered %0.4f",
                   first, first + SlotsMeasured - 1, model[IdealModel].share(first, SlotsMeasured),
                   offered_share(first));
        end
      end
      peak_sum += model[IdealModel].peak_im_cells;
      drop_sum += model[IdealModel].limit_drops;

      // sampling spread of the unmasked fabric in the window before the mask
      begin
        real spread;
        spread = model[IdealModel].share(before_slot - SlotsMeasured, SlotsMeasured) -
            offered_share(before_slot - SlotsMeasured);
        spread_sum += spread;
        spread_square_sum += spread ** 2;
        if (spread < -SamplingTolerance) spread_below++;
      end

      offered = offered_share(boundary + SlotsSettle);
      for (int x = 0; x < Models; x++) begin
        real earlier;
        real bound;
        figure[x] = model[x].share(boundary + SlotsSettle, SlotsMeasured);
        earlier   = model[x].share(before_slot - SlotsMeasured, SlotsMeasured);
        if (load >= FullLoad) bound = KeptShare * earlier - SamplingTolerance;
        else bound = (offered < KeptShare ? offered : KeptShare) - SamplingTolerance;
        figure_sum[x] += figure[x];
        difference_sum[x] += figure[x] - figure[IdealModel];
        difference_square_sum[x] += (figure[x] - figure[IdealModel]) ** 2;
        if (figure[x] < bound) misses[x]++;
        $display(
            "model mask: seed %0d %s: delivered %0.4f, offered %0.4f, before %0.4f, bound %0.4f",
            seed, model_name(x), figure[x], offered, earlier, bound);
      end
      lost_sum += model[FailedModel].lost_cells;
    end

    $display("model mask: %s, load %0d/1000, %0d warm-up slots, %0d seeds", scheme_name, load,
             warmup_slots, seeds);
    for (int x = 0; x < Models; x++) begin
      real mean;
      mean = difference_sum[x] / seeds;
      $display(
          "model mask: %s mean %0.4f, %0d seeds below the bound, less the ideal mask %0.4f (standard deviation %0.4f)",
          model_name(x), figure_sum[x] / seeds, misses[x], mean,
          $sqrt(difference_square_sum[x] / seeds - mean ** 2));
    end
    $display("model mask: the failed CM lost %0.1f cells per seed", real'(lost_sum) / seeds);
    $display(
        "model mask: ideal mask, peak cells in an IM %0.1f and blocked VOQ drops %0.1f per seed",
        real'(peak_sum) / seeds, real'(drop_sum) / seeds);
    $display(
        "model mask: before the mask, delivered less offered, mean %0.4f, standard deviation %0.4f, %0d seeds below the tolerance",
        spread_sum / seeds, $sqrt(spread_square_sum / seeds - (spread_sum / seeds) ** 2),
        spread_below);
    if (early_differences > 0) begin
      errors++;
      $error("model mask: the models differ in %0d slots before the boundary", early_differences);
    end
    // the tag lets the regression tell a miss of the bound from any other failure
    if (misses[IdealModel] > 0) begin
      errors++;
      $error("model mask: [mask_throughput] the ideal mask misses the bound in %0d of %0d seeds",
             misses[IdealModel], seeds);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
