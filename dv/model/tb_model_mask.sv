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

  // the ideal mask and the fabric's mask rule, on the same offered cells
  localparam int IdealModel = 0;
  localparam int FabricRuleModel = 1;
  localparam int Models = 2;

  akm_fabric_model model[Models];
  int offered_in_slot[int];

  int load;
  int warmup_slots;
  int seeds;
  string scheme_name;
  scheme_e scheme;
  int errors;

  function automatic real offered_share(int first_slot);
    longint total;
    total = 0;
    for (int s = first_slot; s < first_slot + SlotsMeasured; s++) begin
      if (offered_in_slot.exists(s)) total += offered_in_slot[s];
    end
    return real'(total) / (real'(Ports) * SlotsMeasured);
  endfunction

  // the matches of both models agree until the mask is broadcast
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
    int misses[Models];
    real difference_sum;
    real difference_square_sum;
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
    difference_sum = 0.0;
    difference_square_sum = 0.0;
    early_differences = 0;
    spread_sum = 0.0;
    spread_square_sum = 0.0;
    spread_below = 0;
    for (int x = 0; x < Models; x++) begin
      figure_sum[x] = 0.0;
      misses[x] = 0;
    end

    for (int seed = 1; seed <= seeds; seed++) begin
      int boundary;
      real offered;
      real figure[Models];
      void'($urandom(seed));
      offered_in_slot.delete();
      for (int x = 0; x < Models; x++) begin
        model[x] = new(Size, Size, Size, scheme, ImCellCapacity, VoqLimit);
        model[x].dispatch.ideal_mask = x == IdealModel;
      end
      boundary = warmup_slots + MaskDelaySlots;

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

      // sampling spread of the unmasked fabric in the window before the mask
      begin
        real spread;
        spread = model[IdealModel].share(warmup_slots - SlotsMeasured, SlotsMeasured) -
            offered_share(warmup_slots - SlotsMeasured);
        spread_sum += spread;
        spread_square_sum += spread ** 2;
        if (spread < -SamplingTolerance) spread_below++;
      end

      offered = offered_share(boundary + SlotsSettle);
      for (int x = 0; x < Models; x++) begin
        real earlier;
        real bound;
        figure[x] = model[x].share(boundary + SlotsSettle, SlotsMeasured);
        earlier   = model[x].share(warmup_slots - SlotsMeasured, SlotsMeasured);
        if (load >= FullLoad) bound = KeptShare * earlier - SamplingTolerance;
        else bound = (offered < KeptShare ? offered : KeptShare) - SamplingTolerance;
        figure_sum[x] += figure[x];
        if (figure[x] < bound) misses[x]++;
        $display(
            "model mask: seed %0d %s: delivered %0.4f, offered %0.4f, before %0.4f, bound %0.4f",
            seed, x == IdealModel ? "ideal mask" : "fabric rule", figure[x], offered, earlier,
            bound);
      end
      difference_sum += figure[FabricRuleModel] - figure[IdealModel];
      difference_square_sum += (figure[FabricRuleModel] - figure[IdealModel]) ** 2;
    end

    $display("model mask: %s, load %0d/1000, %0d warm-up slots, %0d seeds", scheme_name, load,
             warmup_slots, seeds);
    $display("model mask: ideal mask mean %0.4f, %0d seeds below the bound",
             figure_sum[IdealModel] / seeds, misses[IdealModel]);
    $display("model mask: fabric rule mean %0.4f, %0d seeds below the bound",
             figure_sum[FabricRuleModel] / seeds, misses[FabricRuleModel]);
    $display("model mask: fabric rule less ideal mask, mean %0.4f, standard deviation %0.4f",
             difference_sum / seeds,
             $sqrt(difference_square_sum / seeds - (difference_sum / seeds) ** 2));
    $display(
        "model mask: before the mask, delivered less offered, mean %0.4f, standard deviation %0.4f, %0d seeds below the tolerance",
        spread_sum / seeds, $sqrt(spread_square_sum / seeds - (spread_sum / seeds) ** 2),
        spread_below);
    if (early_differences > 0) begin
      errors++;
      $error("model mask: the models differ in %0d slots before the boundary", early_differences);
    end
    if (misses[IdealModel] > 0) begin
      errors++;
      $error("model mask: the ideal mask misses the bound in %0d of %0d seeds", misses[IdealModel],
             seeds);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
