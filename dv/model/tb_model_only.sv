module tb_model_only;
  import akm_pkg::*;
  import akm_model_pkg::*;

  localparam int MaxFabricPorts = MaxModules * MaxPorts;
  localparam int VoqLimit = 128;
  localparam int TargetPercent = 94;

  // beat 0 reaches the om bank this many cycles after the im reads it
  localparam int OmWriteDelay = ImToOmLatency;
  // earliest egress read of beat 0 after its om write
  localparam int EgressReadDelay = 2;
  // egress read of beat 0 to the freed pulse, and the pulse to its credit message in the
  // input register of the im, one cycle behind the bus
  localparam int FreedDelay = 10;
  localparam int CreditSendDelay = 3;

  typedef struct {
    longint cycle;
    int     source;
  } cell_event_t;

  akm_dispatch_model model;

  cell_event_t       output_queue      [MaxFabricPorts] [$];
  cell_event_t       credit_queue      [MaxFabricPorts] [$];

  int                ports;
  int                links;
  int                modules;
  int                fabric_ports;
  int                load_percent;
  int                warmup_slots;
  int                measured_slots;
  int                iterations;
  scheme_e           scheme;
  string             scheme_name;
  int                seed;

  longint            offered;
  longint            refused;
  longint            delivered;
  longint            dispatched;
  longint            cycle_count;
  int                im_capacity;
  int                im_cells          [    MaxModules];
  int                peak_im_cells;
  int                peak_output_queue;

  // lanes taken as evenly filled, so the fuller lane holds the larger half
  function automatic int free_rows_min(int module_index);
    return im_capacity / 2 - (im_cells[module_index] + 1) / 2;
  endfunction

  // the ingress waits for a free row in each lane, and a VOQ is blocked at its limit or at the
  // free rows of the fuller lane; both count as refused here
  function automatic bit voq_blocked(int module_index, int queue);
    int free_rows;
    free_rows = free_rows_min(module_index);
    return free_rows < 1 || model.occupancy[module_index][queue] >= VoqLimit ||
        model.occupancy[module_index][queue] >= free_rows;
  endfunction

  function automatic void admit_arrivals(int slot_cycle, bit measure);
    if (slot_cycle >= ports) return;
    for (int i = 0; i < modules; i++) begin
      int h;
      int destination;
      int queue;
      h = slot_cycle;
      if ($urandom_range(99) >= load_percent) continue;
      destination = $urandom_range(fabric_ports - 1);
      queue = (destination % ports) * modules + destination / ports;
      if (measure) offered++;
      if (voq_blocked(i, queue)) begin
        if (measure) refused++;
        continue;
      end
      model.admit(i, queue);
      im_cells[i]++;
      if (im_cells[i] > peak_im_cells) peak_im_cells = im_cells[i];
    end
  endfunction

  // egress reader of port h starts one cell per slot at its own phase
  function automatic void serve_outputs(int slot_cycle, bit measure);
    if (slot_cycle >= ports) return;
    for (int j = 0; j < modules; j++) begin
      int port;
      cell_event_t credit_message;
      port = j * ports + slot_cycle;
      if (output_queue[port].size() == 0) continue;
      if (output_queue[port][0].cycle + EgressReadDelay > cycle_count) continue;
      credit_message.source = output_queue[port][0].source;
      credit_message.cycle  = cycle_count + FreedDelay + CreditSendDelay;
      void'(output_queue[port].pop_front());
      credit_queue[port].push_back(credit_message);
      if (measure) delivered++;
    end
  endfunction

  function automatic void send_credits();
    for (int port = 0; port < fabric_ports; port++) begin
      if (credit_queue[port].size() == 0) continue;
      if (credit_queue[port][0].cycle != cycle_count) continue;
      model.credit(credit_queue[port][0].source, port / ports, port % ports, 1);
      void'(credit_queue[port].pop_front());
    end
  endfunction

  // cells of the data slot that starts after this edge
  function automatic void collect_dispatch(bit measure);
    for (int i = 0; i < modules; i++) begin
      for (int r = 0; r < links; r++) begin
        int v;
        int port;
        cell_event_t arrival;
        v = model.dispatch_queue[i][r];
        if (v == Idle) continue;
        port = (v % modules) * ports + v / modules;
        arrival.source = i;
        arrival.cycle = cycle_count + 1 + r + OmWriteDelay;
        output_queue[port].push_back(arrival);
        if (output_queue[port].size() > peak_output_queue) begin
          peak_output_queue = output_queue[port].size();
        end
        im_cells[i]--;
        if (measure) dispatched++;
      end
    end
  endfunction

  initial begin
    real throughput;
    real dispatch_rate;
    real offered_load;

    if (!$value$plusargs("scheme=%s", scheme_name)) scheme_name = "crrd";
    if (!$value$plusargs("ports=%d", ports)) ports = MaxPorts;
    if (!$value$plusargs("links=%d", links)) links = MaxLinks;
    if (!$value$plusargs("modules=%d", modules)) modules = MaxModules;
    fabric_ports = ports * modules;
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 95;
    if (!$value$plusargs("iterations=%d", iterations)) iterations = 4;
    if (!$value$plusargs("warmup=%d", warmup_slots)) warmup_slots = 2000;
    if (!$value$plusargs("slots=%d", measured_slots)) measured_slots = 20000;
    if (!$value$plusargs("traffic_seed=%d", seed)) seed = 1;
    if (!$value$plusargs("im_cells=%d", im_capacity)) im_capacity = ImCellCapacity;
    case (scheme_name)
      "crrd":   scheme = SchemeCrrd;
      "cmsd":   scheme = SchemeCmsd;
      "crrdog": scheme = SchemeCrrdOg;
      default: begin
        $error("model only: unknown scheme %s", scheme_name);
        $finish;
      end
    endcase
    void'($urandom(seed));

    model = new(ports, links, modules, scheme);
    model.configure(iterations, 1'b1);
    for (int i = 0; i < modules; i++) im_cells[i] = 0;
    offered = 0;
    refused = 0;
    delivered = 0;
    dispatched = 0;
    cycle_count = 0;
    peak_im_cells = 0;
    peak_output_queue = 0;

    for (int slot = 0; slot < warmup_slots + measured_slots; slot++) begin
      bit measure;
      measure = slot >= warmup_slots;
      for (int slot_cycle = 0; slot_cycle < SlotCycles; slot_cycle++) begin
        admit_arrivals(slot_cycle, measure);
        serve_outputs(slot_cycle, measure);
        send_credits();
        model.tick(slot_cycle);
        if (slot_cycle == LastSlotCycle) begin
          collect_dispatch(slot + 1 >= warmup_slots && slot + 1 < warmup_slots + measured_slots);
        end
        cycle_count++;
      end
    end

    throughput = 100.0 * delivered / (real'(fabric_ports) * measured_slots);
    dispatch_rate = 100.0 * dispatched / (real'(fabric_ports) * measured_slots);
    offered_load = 100.0 * offered / (real'(fabric_ports) * measured_slots);
    $display("model only: N=%0d M=%0d K=%0d, scheme %s, %0d iterations, load %0d%%", ports, links,
             modules, scheme_name, iterations, load_percent);
    $display("model only: %0d warm-up and %0d measured slots, %0d cells per IM", warmup_slots,
             measured_slots, im_capacity);
    $display(
        "model only: offered %0d cells (%.2f%%), refused %0d, dispatched %.2f%%, delivered %0d cells",
        offered, offered_load, refused, dispatch_rate, delivered);
    $display(
        "model only: %0d regular grants, %0d lost requests, %0d open grants (%0d taken), %0d dropped matches",
        model.regular_grants, model.lost_requests, model.open_grants, model.open_grants_taken,
        model.dropped_matches);
    $display("model only: peak IM cells %0d, peak output queue %0d cells", peak_im_cells,
             peak_output_queue);
    $display("model only: delivered throughput %.2f%% of slot capacity (target %0d%%)", throughput,
             TargetPercent);
    if (delivered == 0 || throughput < TargetPercent) begin
      $error("TEST FAILED: delivered throughput below the target");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
