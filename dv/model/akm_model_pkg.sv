package akm_model_pkg;
  import akm_pkg::*;

  localparam int MaxLinks = 8;
  localparam int MaxQueues = MaxModules * MaxPorts;
  localparam int MaxFabricPorts = MaxModules * MaxPorts;
  localparam int Idle = -1;
  localparam int InitialCredits = OmCellsPerPair;
  localparam int DefaultIterations = 4;
  localparam int Epochs = 1 << EpochWidth;

  // pointer sets, one per matching parity
  localparam int PointerSets = 2;
  localparam int EverySet = -1;

  // indirect pointer kinds of the matcher space
  localparam int PointerKindLink = 0;
  localparam int PointerKindQueue = 1;
  localparam int PointerKindSlave = 2;
  localparam int SlaveStride = 8;

  // indirect pointer address fields
  localparam int SpaceShift = 12;
  localparam int SetShift = 11;
  localparam int ModuleShift = 8;
  localparam int KindShift = 6;
  localparam int IndexMask = 'h3F;
  localparam int ModuleMask = 'h7;
  localparam int KindMask = 'h3;
  localparam int OutputMask = 'h7;

  typedef logic [MaxQueues-1:0] queue_mask_t;
  typedef logic [MaxLinks-1:0] link_mask_t;

  // first set bit of mask at or after start, wrapping to bit 0
  function automatic int round_robin_pick(input queue_mask_t mask, input int start);
    queue_mask_t upper;
    queue_mask_t lowest;
    if (mask == '0) return Idle;
    upper = mask & ({MaxQueues{1'b1}} << start);
    if (upper != '0) mask = upper;
    lowest = mask & (~mask + 1'b1);
    return $clog2(lowest);
  endfunction

  function automatic int matcher_pointer_address(int pointer_set, int module_index, int kind,
                                                 int index);
    return (int'(IndMatcher) << SpaceShift) | (pointer_set << SetShift) |
        (module_index << ModuleShift) | (kind << KindShift) | index;
  endfunction

  function automatic int central_pointer_address(int pointer_set, int central_index,
                                                 int output_module);
    return (int'(IndCentral) << SpaceShift) | (pointer_set << SetShift) |
        (central_index << ModuleShift) | output_module;
  endfunction

  typedef struct {
    int module_index;
    int queue;
    int count;
  } counter_update_t;

  typedef struct {
    int port;
    int source;
    bit reply;
    int epoch;
    int count;
  } credit_message_t;

  class akm_dispatch_model;
    int n;
    int m;
    int k;
    int queues;
    int fabric_ports;
    scheme_e scheme;

    // configuration, taken with the slot sample
    int iterations;
    bit sched_enable;
    int active_iterations;

    int slot;

    // per-VOQ counters of every IM
    int occupancy[MaxModules][MaxQueues];
    int inflight[MaxModules][MaxQueues];
    int credits[MaxModules][MaxQueues];

    // slot sample
    queue_mask_t eligible[MaxModules];
    int sample_cells[MaxModules][MaxQueues];
    int sample_credits[MaxModules][MaxQueues];

    // pointers of both sets
    int link_pointer[PointerSets][MaxModules][MaxLinks];
    int queue_pointer[PointerSets][MaxModules][MaxQueues];
    int slave_pointer[PointerSets][MaxModules][MaxModules][MaxLinks];
    int central_pointer[PointerSets][MaxLinks][MaxModules];

    // requests of the matching in phase 2
    int request_queue[MaxModules][MaxLinks];

    // outcome of the slot that ended last
    int match_queue[MaxModules][MaxLinks];
    bit match_dropped[MaxModules][MaxLinks];
    int dispatch_queue[MaxModules][MaxLinks];
    bit dispatch_open[MaxModules][MaxLinks];
    int phase1_set;

    queue_mask_t group_mask[MaxModules];

    // CM mask in force, staged at the end of the slot it was seen in
    link_mask_t mask;
    // The ideal mask takes the masked links out of phase 1 at the boundary and lets their CMs
    // serve the matching before it, so no match is lost, and it takes no resync.
    bit ideal_mask;
    bit mask_staged_valid;
    link_mask_t mask_staged;
    bit mask_seen_valid;
    link_mask_t mask_seen;

    // requests and grants of the running phase 2 that arrived with bad parity
    bit request_dropped[MaxModules][MaxLinks];
    bit grant_dropped[MaxModules][MaxLinks];

    // resync freeze and epochs
    bit frozen[MaxModules][MaxQueues];
    bit frozen_slot_start[MaxModules][MaxQueues];
    bit frozen_last_cycle[MaxModules][MaxQueues];
    int epoch[MaxFabricPorts];
    int resync_staged[MaxFabricPorts];
    int resync_seen[MaxFabricPorts];

    // events of the current cycle and the credit register stage
    counter_update_t admissions[$];
    credit_message_t credit_arrivals[$];
    counter_update_t credit_registered[$];
    counter_update_t reply_registered[$];
    counter_update_t reads[$];

    // statistics
    longint regular_grants;
    longint lost_requests;
    longint open_grants;
    longint open_grants_taken;
    longint dropped_matches;
    longint dispatched_cells;
    longint ignored_credits;
    longint replies_taken;
    int counter_errors;

    function new(int ports, int links, int modules, scheme_e scheme_select);
      n = ports;
      m = links;
      k = modules;
      queues = ports * modules;
      fabric_ports = ports * modules;
      scheme = scheme_select;
      ideal_mask = 1'b0;
      for (int j = 0; j < MaxModules; j++) begin
        group_mask[j] = '0;
        if (j < k) begin
          for (int h = 0; h < n; h++) group_mask[j][h*k+j] = 1'b1;
        end
      end
      reset();
    endfunction

    function void reset();
      iterations = DefaultIterations;
      sched_enable = 1'b1;
      active_iterations = DefaultIterations;
      slot = 0;
      phase1_set = 0;
      mask = '0;
      mask_staged_valid = 1'b0;
      mask_staged = '0;
      mask_seen_valid = 1'b0;
      mask_seen = '0;
      for (int p = 0; p < MaxFabricPorts; p++) begin
        epoch[p] = 0;
        resync_staged[p] = 0;
        resync_seen[p] = 0;
      end
      for (int i = 0; i < MaxModules; i++) begin
        eligible[i] = '0;
        for (int v = 0; v < MaxQueues; v++) begin
          occupancy[i][v] = 0;
          inflight[i][v] = 0;
          credits[i][v] = InitialCredits;
          sample_cells[i][v] = 0;
          sample_credits[i][v] = InitialCredits;
          frozen[i][v] = 1'b0;
          frozen_slot_start[i][v] = 1'b0;
          frozen_last_cycle[i][v] = 1'b0;
        end
        for (int r = 0; r < MaxLinks; r++) begin
          request_queue[i][r] = Idle;
          match_queue[i][r] = Idle;
          match_dropped[i][r] = 1'b0;
          dispatch_queue[i][r] = Idle;
          dispatch_open[i][r] = 1'b0;
          request_dropped[i][r] = 1'b0;
          grant_dropped[i][r] = 1'b0;
        end
      end
      for (int set = 0; set < PointerSets; set++) begin
        for (int i = 0; i < MaxModules; i++) begin
          for (int v = 0; v < MaxQueues; v++) queue_pointer[set][i][v] = 0;
          for (int r = 0; r < MaxLinks; r++) begin
            link_pointer[set][i][r] = 0;
            central_pointer[set][r][i] = 0;
            for (int j = 0; j < MaxModules; j++) slave_pointer[set][i][j][r] = 0;
          end
        end
      end
      admissions.delete();
      credit_arrivals.delete();
      credit_registered.delete();
      reply_registered.delete();
      reads.delete();
      regular_grants = 0;
      lost_requests = 0;
      open_grants = 0;
      open_grants_taken = 0;
      dropped_matches = 0;
      dispatched_cells = 0;
      ignored_credits = 0;
      replies_taken = 0;
      counter_errors = 0;
    endfunction

    // pointer preload by IM or CM, kind and index, into one set or both
    function void preload_matcher(int module_index, int kind, int index, int value,
                                  int pointer_set = EverySet);
      for (int set = 0; set < PointerSets; set++) begin
        if (pointer_set != EverySet && pointer_set != set) continue;
        case (kind)
          PointerKindLink: link_pointer[set][module_index][index] = value;
          PointerKindQueue: queue_pointer[set][module_index][index] = value;
          PointerKindSlave:
          slave_pointer[set][module_index][index/SlaveStride][index%SlaveStride] = value;
          default: $error("model: pointer kind %0d does not exist", kind);
        endcase
      end
    endfunction

    function void preload_central(int central_index, int output_module, int value,
                                  int pointer_set = EverySet);
      for (int set = 0; set < PointerSets; set++) begin
        if (pointer_set != EverySet && pointer_set != set) continue;
        central_pointer[set][central_index][output_module] = value;
      end
    endfunction

    // pointer preload by the indirect register address
    function void preload_address(int address, int value);
      int space;
      int set;
      space = (address >> SpaceShift) & 'hF;
      set   = (address >> SetShift) & 1;
      if (space == int'(IndMatcher)) begin
        preload_matcher((address >> ModuleShift) & ModuleMask, (address >> KindShift) & KindMask,
                        address & IndexMask, value, set);
      end else if (space == int'(IndCentral)) begin
        preload_central((address >> ModuleShift) & ModuleMask, address & OutputMask, value, set);
      end else begin
        $error("model: address %h is not a pointer", address);
      end
    endfunction

    // pointer value at an indirect register address
    function int pointer_at(int address);
      int space;
      int set;
      int module_index;
      int index;
      space = (address >> SpaceShift) & 'hF;
      set = (address >> SetShift) & 1;
      module_index = (address >> ModuleShift) & ModuleMask;
      index = address & IndexMask;
      if (space == int'(IndCentral)) return central_pointer[set][module_index][address&OutputMask];
      if (space != int'(IndMatcher)) return Idle;
      case ((address >> KindShift) & KindMask)
        PointerKindLink: return link_pointer[set][module_index][index];
        PointerKindQueue: return queue_pointer[set][module_index][index];
        PointerKindSlave:
        return slave_pointer[set][module_index][index/SlaveStride][index%SlaveStride];
        default: return Idle;
      endcase
    endfunction

    function void configure(int iteration_count, bit enable);
      iterations   = iteration_count;
      sched_enable = enable;
    endfunction

    // mask and resync changes of the control broadcast in the current cycle
    function void control(bit mask_update, link_mask_t mask_value, bit resync_update,
                          resync_scope_e resync_scope, int resync_index);
      if (mask_update) begin
        mask_seen_valid = 1'b1;
        mask_seen = mask_value;
      end
      if (resync_update && !ideal_mask) begin
        for (int p = 0; p < fabric_ports; p++) begin
          if (resync_scope == ResyncAll ||
              (resync_scope == ResyncModule && p / n == resync_index) ||
              (resync_scope == ResyncPort && p == resync_index)) begin
            resync_seen[p]++;
          end
        end
      end
    endfunction

    // a request of IM i on link r that its CM drops, in cycle 0 of phase 2
    function void corrupt_request(int module_index, int link);
      request_dropped[module_index][link] = 1'b1;
    endfunction

    // a grant on link r that IM i takes as no grant, in cycle 4 of phase 2
    function void corrupt_grant(int module_index, int link);
      grant_dropped[module_index][link] = 1'b1;
    endfunction

    // inputs of the current cycle
    function void admit(int module_index, int queue);
      counter_update_t update;
      update.module_index = module_index;
      update.queue = queue;
      update.count = 1;
      admissions.push_back(update);
    endfunction

    // a message with good parity in the input register of egress port p in the IMs
    function void credit_message(int port, int source, bit reply, int message_epoch, int count);
      credit_message_t message;
      message.port   = port;
      message.source = source;
      message.reply  = reply;
      message.epoch  = message_epoch;
      message.count  = count;
      credit_arrivals.push_back(message);
    endfunction

    // a credit of the current epoch, for traffic without resyncs
    function void credit(int module_index, int output_module, int port, int count);
      int p;
      p = output_module * n + port;
      credit_message(p, module_index, 1'b0, epoch[p], count);
    endfunction

    // classify the messages of this cycle against the state of this cycle
    function void receive_credits(bit last_cycle);
      foreach (credit_arrivals[index]) begin
        credit_message_t message;
        counter_update_t update;
        int v;
        message = credit_arrivals[index];
        if (message.source >= k || message.epoch != epoch[message.port]) begin
          ignored_credits++;
          continue;
        end
        v = (message.port % n) * k + message.port / n;
        update.module_index = message.source;
        update.queue = v;
        update.count = message.count;
        if (!message.reply) begin
          if (frozen[message.source][v]) ignored_credits++;
          else credit_registered.push_back(update);
        end else if (frozen[message.source][v] &&
                     !(last_cycle && resync_staged[message.port] > 0)) begin
          reply_registered.push_back(update);
        end else begin
          ignored_credits++;
        end
      end
      credit_arrivals.delete();
    endfunction

    // end of one clock cycle
    function void tick(int slot_cycle);
      bit last_cycle;
      counter_update_t arrived_credits[$];
      counter_update_t arrived_replies[$];
      last_cycle = slot_cycle == LastSlotCycle;

      // the matcher takes the iteration count at the end of cycle 0
      if (slot_cycle == 0) begin
        active_iterations = iterations;
        frozen_slot_start = frozen;
      end
      if (last_cycle) frozen_last_cycle = frozen;

      arrived_credits = credit_registered;
      arrived_replies = reply_registered;
      credit_registered.delete();
      reply_registered.delete();
      receive_credits(last_cycle);

      foreach (reads[index]) begin
        occupancy[reads[index].module_index][reads[index].queue]--;
        inflight[reads[index].module_index][reads[index].queue]--;
      end
      reads.delete();

      if (last_cycle) end_slot();

      foreach (admissions[index]) begin
        occupancy[admissions[index].module_index][admissions[index].queue]++;
      end
      admissions.delete();
      foreach (arrived_credits[index]) begin
        credits[arrived_credits[index].module_index][arrived_credits[index].queue] +=
            arrived_credits[index].count;
      end

      // a reply replaces every other credit change of its edge
      foreach (arrived_replies[index]) begin
        int count;
        count = arrived_replies[index].count;
        credits[arrived_replies[index].module_index][arrived_replies[index].queue] =
            count >= InitialCredits ? 0 : InitialCredits - count;
        frozen[arrived_replies[index].module_index][arrived_replies[index].queue] = 1'b0;
        replies_taken++;
      end

      if (last_cycle) begin
        apply_resyncs();
        take_sample();
        slot++;
      end
    endfunction

    // freeze the ports of the resyncs seen in the previous slot
    function void apply_resyncs();
      for (int p = 0; p < fabric_ports; p++) begin
        if (resync_staged[p] > 0) begin
          for (int i = 0; i < k; i++) frozen[i][(p%n)*k+p/n] = 1'b1;
          epoch[p] = (epoch[p] + resync_staged[p]) % Epochs;
        end
        resync_staged[p] = resync_seen[p];
        resync_seen[p]   = 0;
      end
    endfunction

    function void take_sample();
      for (int i = 0; i < k; i++) begin
        eligible[i] = '0;
        for (int v = 0; v < queues; v++) begin
          if (inflight[i][v] < 0 || inflight[i][v] > 2 || inflight[i][v] > occupancy[i][v] ||
              credits[i][v] < 0 || credits[i][v] > InitialCredits) begin
            counter_errors++;
            if (counter_errors <= 10) begin
              $error("model: slot %0d IM %0d VOQ %0d occupancy %0d in flight %0d credits %0d",
                     slot, i, v, occupancy[i][v], inflight[i][v], credits[i][v]);
            end
          end
          sample_cells[i][v] = occupancy[i][v] - inflight[i][v];
          sample_credits[i][v] = credits[i][v];
          eligible[i][v] = sched_enable && sample_cells[i][v] > 0 && credits[i][v] > 0 &&
              !frozen_last_cycle[i][v] && !frozen[i][v];
        end
      end
    endfunction

    // phase 1 of one IM on the slot sample and pointer set
    function void phase1(int i, int set);
      queue_mask_t available;
      int granted_queue[MaxLinks];
      bit link_matched[MaxLinks];
      available = eligible[i];
      for (int r = 0; r < m; r++) begin
        link_matched[r]   = mask[r];
        match_queue[i][r] = Idle;
      end

      for (int iteration = 0; iteration < active_iterations; iteration++) begin
        bit any_grant;
        any_grant = 1'b0;

        // link arbiters grant
        for (int r = 0; r < m; r++) begin
          granted_queue[r] = Idle;
          if (!link_matched[r]) begin
            if (scheme == SchemeCmsd) granted_queue[r] = master_slave_grant(i, r, set, available);
            else granted_queue[r] = round_robin_pick(available, link_pointer[set][i][r]);
          end
          if (granted_queue[r] != Idle) any_grant = 1'b1;
        end
        if (!any_grant) break;

        // VOQ arbiters accept
        for (int r = 0; r < m; r++) begin
          int v;
          queue_mask_t granting_links;
          int accepted;
          v = granted_queue[r];
          if (v == Idle || !available[v]) continue;
          granting_links = '0;
          for (int link = 0; link < m; link++) begin
            if (granted_queue[link] == v) granting_links[link] = 1'b1;
          end
          accepted = round_robin_pick(granting_links, queue_pointer[set][i][v]);
          match_queue[i][accepted] = v;
          link_matched[accepted] = 1'b1;
          available[v] = 1'b0;
        end
      end
    endfunction

    // CMSD grant of link r: master picks a group, its slave picks a VOQ
    function int master_slave_grant(int i, int r, int set, queue_mask_t available);
      queue_mask_t groups;
      queue_mask_t members;
      int j;
      int h;
      groups = '0;
      for (int group = 0; group < k; group++) begin
        if ((available & group_mask[group]) != '0) groups[group] = 1'b1;
      end
      j = round_robin_pick(groups, link_pointer[set][i][r]);
      if (j == Idle) return Idle;
      members = '0;
      for (int port = 0; port < n; port++) members[port] = available[port*k+j];
      h = round_robin_pick(members, slave_pointer[set][i][j][r]);
      return h * k + j;
    endfunction

    function void end_slot();
      bit central_granted[MaxModules][MaxLinks];
      bit granted[MaxModules][MaxLinks];
      int open_module[MaxModules][MaxLinks];
      int new_request[MaxModules][MaxLinks];
      int phase2_set;

      // matching s reads set s mod 2, phase 2 in slot s serves matching s-1
      phase1_set = slot % PointerSets;
      phase2_set = (slot + 1) % PointerSets;

      // phase 1 of the ending slot runs on pointers not yet moved at this edge
      for (int i = 0; i < k; i++) phase1(i, phase1_set);

      // phase 2 of the previous matching in every unmasked CM
      for (int i = 0; i < k; i++) begin
        for (int r = 0; r < m; r++) begin
          central_granted[i][r] = 1'b0;
          open_module[i][r] = Idle;
        end
      end
      for (int r = 0; r < m; r++) begin
        queue_mask_t requesters[MaxModules];
        queue_mask_t losers;
        queue_mask_t opened;
        if (mask[r] && !ideal_mask) continue;
        for (int j = 0; j < k; j++) requesters[j] = '0;
        for (int i = 0; i < k; i++) begin
          if (request_queue[i][r] != Idle && !request_dropped[i][r]) begin
            requesters[request_queue[i][r]%k][i] = 1'b1;
          end
        end
        losers = '0;
        for (int j = 0; j < k; j++) begin
          int winner;
          winner = round_robin_pick(requesters[j], central_pointer[phase2_set][r][j]);
          if (winner != Idle) begin
            central_granted[winner][r] = 1'b1;
            losers |= requesters[j];
            losers[winner] = 1'b0;
          end
        end
        if (scheme == SchemeCrrdOg) begin
          opened = '0;
          for (int j = 0; j < k; j++) begin
            int receiver;
            if (requesters[j] != '0) continue;
            receiver = round_robin_pick(losers & ~opened, central_pointer[phase2_set][r][j]);
            if (receiver != Idle) begin
              open_module[receiver][r] = j;
              opened[receiver] = 1'b1;
            end
          end
        end
      end

      // a grant with bad parity is no grant at the IM
      for (int i = 0; i < k; i++) begin
        for (int r = 0; r < m; r++) begin
          granted[i][r] = central_granted[i][r] && !grant_dropped[i][r];
          if (grant_dropped[i][r]) open_module[i][r] = Idle;
        end
      end

      // IM side: outcomes, open grants, drops, counters
      for (int i = 0; i < k; i++) begin
        queue_mask_t lost;
        queue_mask_t regular;
        queue_mask_t taken;
        lost = '0;
        regular = '0;
        taken = '0;
        for (int r = 0; r < m; r++) begin
          int v;
          v = request_queue[i][r];
          dispatch_queue[i][r] = Idle;
          dispatch_open[i][r] = 1'b0;
          if (v == Idle) continue;
          if (granted[i][r]) begin
            regular[v] = 1'b1;
            dispatch_queue[i][r] = v;
            regular_grants++;
          end else begin
            lost[v] = 1'b1;
            lost_requests++;
            inflight[i][v]--;
            credits[i][v]++;
          end
        end

        for (int r = 0; r < m; r++) begin
          queue_mask_t candidates;
          int v;
          if (open_module[i][r] == Idle) continue;
          open_grants++;
          candidates = '0;
          for (int q = 0; q < queues; q++) begin
            candidates[q] = sample_cells[i][q] + lost[q] >= 1 &&
                sample_credits[i][q] + lost[q] >= 1 && !frozen_slot_start[i][q];
          end
          candidates &= group_mask[open_module[i][r]] & ~regular & ~taken;
          v = round_robin_pick(candidates, 0);
          if (v == Idle) continue;
          taken[v] = 1'b1;
          dispatch_queue[i][r] = v;
          dispatch_open[i][r] = 1'b1;
          open_grants_taken++;
          inflight[i][v]++;
          credits[i][v]--;
        end

        for (int r = 0; r < m; r++) begin
          int v;
          v = match_queue[i][r];
          match_dropped[i][r] = 1'b0;
          new_request[i][r] = Idle;
          if (v == Idle) continue;
          if (taken[v] && (sample_cells[i][v] + lost[v] == 1 ||
                           sample_credits[i][v] + lost[v] == 1)) begin
            match_dropped[i][r] = 1'b1;
            dropped_matches++;
            continue;
          end
          new_request[i][r] = v;
          inflight[i][v]++;
          credits[i][v]--;
        end

        for (int r = 0; r < m; r++) begin
          counter_update_t update;
          if (dispatch_queue[i][r] == Idle) continue;
          update.module_index = i;
          update.queue = dispatch_queue[i][r];
          update.count = 1;
          reads.push_back(update);
          dispatched_cells++;
        end
      end

      // regular grants move the set of their own matching, open grants nothing. P_C
      // moves for every regular grant sent, the IM pointers for every one received.
      for (int i = 0; i < k; i++) begin
        for (int r = 0; r < m; r++) begin
          int v;
          int j;
          int h;
          v = request_queue[i][r];
          if (central_granted[i][r]) central_pointer[phase2_set][r][v%k] = (i + 1) % k;
          if (!granted[i][r]) continue;
          j = v % k;
          h = v / k;
          if (scheme == SchemeCmsd) begin
            link_pointer[phase2_set][i][r] = (j + 1) % k;
            slave_pointer[phase2_set][i][j][r] = (h + 1) % n;
          end else begin
            link_pointer[phase2_set][i][r] = (v + 1) % queues;
          end
          queue_pointer[phase2_set][i][v] = (r + 1) % m;
        end
      end

      for (int i = 0; i < k; i++) begin
        for (int r = 0; r < m; r++) begin
          request_queue[i][r]   = new_request[i][r];
          request_dropped[i][r] = 1'b0;
          grant_dropped[i][r]   = 1'b0;
        end
      end

      // link enables and CM masks change two slot boundaries after the broadcast
      if (mask_staged_valid) mask = mask_staged;
      mask_staged_valid = mask_seen_valid;
      mask_staged = mask_seen;
      mask_seen_valid = 1'b0;
    endfunction

  endclass

  typedef struct {
    longint cycle;
    int     destination;
  } port_cell_t;

  typedef struct {
    longint cycle;
    int     source;
  } egress_cell_t;

  // the source models start a cell in the second cycle after it is handed over, and the cell is
  // admitted in the cycle after its last beat
  localparam int IngressStartDelay = 2;
  localparam int StagingCells = 2;
  // an om queue is read from the cycle after its enqueue at the write of beat 0, and the first
  // egress beat follows the read by 3 cycles
  localparam int EgressReadDelay = 1;
  localparam int EgressBeatDelay = 3;
  // egress read of beat 0 to the freed pulse, and the pulse to its credit message in the input
  // register of the im, one cycle behind the bus
  localparam int FreedDelay = 10;
  localparam int CreditSendDelay = 3;
  // a lost pulse in the beat-0 cycle of the cell to its credit message in the input register
  localparam int LostCreditDelay = 3;

  // The ingress ports, IM buffers, OMs and credit loop around a dispatch model, timed by the
  // interface description, so that a run depends on the offered cells alone. Cycle 0 is the
  // first cycle after reset.
  class akm_fabric_model;
    akm_dispatch_model dispatch;
    int n;
    int m;
    int k;
    int fabric_ports;
    int im_capacity;
    int voq_limit;
    longint cycle;

    port_cell_t offered_cells[MaxFabricPorts][$];
    port_cell_t staged_cells[MaxFabricPorts][$];
    longint transfer_end[MaxFabricPorts];
    int transfer_destination[MaxFabricPorts];
    egress_cell_t output_queue[MaxFabricPorts][$];
    egress_cell_t credit_queue[MaxFabricPorts][$];
    int im_cells[MaxModules];

    // cells by the slot of their first egress beat
    int delivered_in_slot[int];
    longint admitted;
    longint limit_drops;
    longint delivered;
    int peak_im_cells;
    longint waiting_cycles;

    // A failed CM: the cells of its link from a data slot on never arrive, and the om returns
    // each credit when it finds the cell lost in its beat-0 cycle.
    int failed_link;
    int failed_from_slot;
    longint lost_cells;

    function new(int ports, int links, int modules, scheme_e scheme_select, int capacity,
                 int limit);
      n = ports;
      m = links;
      k = modules;
      fabric_ports = ports * modules;
      im_capacity = capacity;
      voq_limit = limit;
      dispatch = new(ports, links, modules, scheme_select);
      cycle = 0;
      for (int p = 0; p < MaxFabricPorts; p++) transfer_end[p] = -1;
      for (int i = 0; i < MaxModules; i++) im_cells[i] = 0;
      admitted = 0;
      limit_drops = 0;
      delivered = 0;
      peak_im_cells = 0;
      waiting_cycles = 0;
      failed_link = -1;
      failed_from_slot = 0;
      lost_cells = 0;
    endfunction

    // a cell handed to ingress port p at the end of the given cycle
    function void offer(int port, int destination, longint offer_cycle);
      port_cell_t item;
      item.cycle = offer_cycle;
      item.destination = destination;
      offered_cells[port].push_back(item);
    endfunction

    function int queue_of(int destination);
      return (destination % n) * k + destination / n;
    endfunction

    // lanes taken as evenly filled, so the fuller lane holds the larger half
    function int free_rows(int module_index);
      return im_capacity / 2 - (im_cells[module_index] + 1) / 2;
    endfunction

    // a waiting cell is admitted when its im has a free row and dropped at a blocked voq
    function void ingress();
      for (int p = 0; p < fabric_ports; p++) begin
        int i;
        i = p / n;
        if (transfer_end[p] >= 0 && transfer_end[p] == cycle - 1) begin
          port_cell_t item;
          item.cycle = cycle;
          item.destination = transfer_destination[p];
          staged_cells[p].push_back(item);
          transfer_end[p] = -1;
        end

        if (staged_cells[p].size() > 0 && staged_cells[p][0].cycle <= cycle) begin
          int v;
          int rows;
          v = queue_of(staged_cells[p][0].destination);
          rows = free_rows(i);
          if (rows < 1) begin
            waiting_cycles++;
          end else begin
            void'(staged_cells[p].pop_front());
            if (dispatch.occupancy[i][v] >= voq_limit || dispatch.occupancy[i][v] >= rows) begin
              limit_drops++;
            end else begin
              dispatch.admit(i, v);
              admitted++;
              im_cells[i]++;
              if (im_cells[i] > peak_im_cells) peak_im_cells = im_cells[i];
            end
          end
        end

        if (transfer_end[p] < 0 && offered_cells[p].size() > 0 &&
            offered_cells[p][0].cycle + IngressStartDelay <= cycle &&
            staged_cells[p].size() < StagingCells) begin
          transfer_destination[p] = offered_cells[p][0].destination;
          transfer_end[p] = cycle + CellBeats - 1;
          void'(offered_cells[p].pop_front());
        end
      end
    endfunction

    // the egress reader of port h starts one cell per slot in slot cycle h
    function void egress(int slot_cycle);
      if (slot_cycle >= n) return;
      for (int j = 0; j < k; j++) begin
        int port;
        egress_cell_t message;
        longint first_beat;
        port = j * n + slot_cycle;
        if (output_queue[port].size() == 0) continue;
        if (output_queue[port][0].cycle + EgressReadDelay > cycle) continue;
        message.source = output_queue[port][0].source;
        message.cycle  = cycle + FreedDelay + CreditSendDelay;
        void'(output_queue[port].pop_front());
        queue_credit(port, message);
        first_beat = cycle + EgressBeatDelay;
        if (delivered_in_slot.exists(first_beat / SlotCycles)) begin
          delivered_in_slot[first_beat/SlotCycles]++;
        end else begin
          delivered_in_slot[first_beat/SlotCycles] = 1;
        end
        delivered++;
      end
    endfunction

    function void send_credits();
      for (int port = 0; port < fabric_ports; port++) begin
        while (credit_queue[port].size() > 0 && credit_queue[port][0].cycle <= cycle) begin
          dispatch.credit(credit_queue[port][0].source, port / n, port % n, 1);
          void'(credit_queue[port].pop_front());
        end
      end
    endfunction

    function void queue_credit(int port, egress_cell_t message);
      int place;
      place = credit_queue[port].size();
      while (place > 0 && credit_queue[port][place-1].cycle > message.cycle) place--;
      credit_queue[port].insert(place, message);
    endfunction

    // cells of the data slot that starts after this edge, queued at each port in the order of
    // their om writes, which follow the link index
    function void collect_dispatch();
      for (int r = 0; r < m; r++) begin
        for (int i = 0; i < k; i++) begin
          int v;
          egress_cell_t arrival;
          v = dispatch.dispatch_queue[i][r];
          if (v == Idle) continue;
          arrival.source = i;
          arrival.cycle  = cycle + 1 + r + ImToOmLatency;
          im_cells[i]--;
          if (r == failed_link && dispatch.slot >= failed_from_slot) begin
            arrival.cycle += LostCreditDelay;
            queue_credit((v % k) * n + v / k, arrival);
            lost_cells++;
            continue;
          end
          output_queue[(v%k)*n+v/k].push_back(arrival);
        end
      end
    endfunction

    // end of one clock cycle
    function void step();
      int slot_cycle;
      slot_cycle = int'(cycle % SlotCycles);
      ingress();
      egress(slot_cycle);
      send_credits();
      dispatch.tick(slot_cycle);
      if (slot_cycle == LastSlotCycle) collect_dispatch();
      cycle++;
    endfunction

    // cells per port and slot, first egress beats in the given slots
    function real share(int first_slot, int slots);
      longint total;
      total = 0;
      for (int s = first_slot; s < first_slot + slots; s++) begin
        if (delivered_in_slot.exists(s)) total += delivered_in_slot[s];
      end
      return real'(total) / (real'(fabric_ports) * slots);
    endfunction

  endclass

endpackage
