package akm_scoreboard_pkg;
  import akm_pkg::*;
  import akm_cell_pkg::*;

  typedef enum int {
    StateSending,
    StateWaiting,
    StateAdmitted,
    StateDelivered,
    StateDropped,
    StateReset
  } cell_state_e;

  class akm_cell_record;
    akm_cell     item;
    cell_state_e state;
    drop_e       reason;
    int          voq;
    longint      write_cycle;
  endclass

  class akm_queue_entry;
    int     tag;
    longint write_cycle;
  endclass

  class akm_scoreboard;
    int             n;
    int             k;
    int             ports;

    akm_cell_record records[int];
    int             pending           [] [$];
    akm_queue_entry voq_queue         [] [$];
    int             limit_dropped     [] [$];

    // expected ingress counters per port and reason, egress counters per port
    longint         ingress_count     [] [6];
    longint         egress_count      [];
    longint         egress_user_count [];

    int             errors;
    int             next_tag;
    int             sequence_number   [];

    longint         delivered;
    longint         latency_worst;
    longint         latency_sum;
    bit             allow_limit_drops;
    bit             exact_limit_drops;
    bit             show_errors;

    function new(int n_ports_per_module, int modules);
      n = n_ports_per_module;
      k = modules;
      ports = n * k;
      pending = new[ports];
      limit_dropped = new[ports];
      voq_queue = new[ports * MaxPorts * MaxModules];
      ingress_count = new[ports];
      egress_count = new[ports];
      egress_user_count = new[ports];
      sequence_number = new[ports * MaxPorts * MaxModules];
      errors = 0;
      next_tag = 1;
      allow_limit_drops = 0;
      exact_limit_drops = 1;
      show_errors = 1;
      clear_counts();
      delivered = 0;
      latency_worst = 0;
      latency_sum = 0;
    endfunction

    function void clear_counts();
      for (int p = 0; p < ports; p++) begin
        for (int r = 0; r < 6; r++) ingress_count[p][r] = 0;
        egress_count[p] = 0;
        egress_user_count[p] = 0;
      end
    endfunction

    function void fail(string message);
      errors++;
      if (show_errors) $error("scoreboard: %s", message);
    endfunction

    function int voq_of(int dest_module, int dest_port);
      return dest_port * k + dest_module;
    endfunction

    // build a cell for ingress port to fabric destination (module, port)
    function akm_cell make_cell(int ingress_port, int dest_module, int dest_port,
                                fault_e fault = FaultNone);
      akm_cell item;
      int im;
      int voq_key;
      item = new();
      im = ingress_port / n;
      voq_key = ingress_port / n * (MaxPorts * MaxModules) + dest_port * MaxModules + dest_module;
      item.ingress_port = ingress_port;
      item.dest_module = dest_module;
      item.dest_port = dest_port;
      item.egress_port = dest_module * n + dest_port;
      item.tag = next_tag++;
      item.sequence_number = sequence_number[voq_key];
      sequence_number[voq_key] = (sequence_number[voq_key] + 1) % 65536;
      item.fault = fault;
      item.framing_beats = CellBeats;
      item.data =
          build_data(dest_module, dest_port, item.sequence_number, 0, item.tag, ingress_port);
      case (fault)
        FaultCrc:     item.data = corrupt_crc(item.data);
        FaultParity:  item.data = corrupt_parity(item.data);
        FaultFraming: item.framing_beats = 1 + int'($urandom_range(CellBeats - 2));
        default:      ;
      endcase
      return item;
    endfunction

    // a cell handed to a source model
    function void queued(akm_cell item);
      akm_cell_record record;
      record = new();
      record.item = item;
      record.state = StateSending;
      record.voq = (item.dest_module < k && item.dest_port < n) ?
          voq_of(item.dest_module, item.dest_port) : -1;
      records[item.tag] = record;
    endfunction

    function drop_e expected_drop(akm_cell item);
      case (item.fault)
        FaultFraming: return DropFraming;
        FaultParity: return DropParity;
        FaultCrc: return DropCrc;
        default: return (item.dest_module >= k || item.dest_port >= n) ? DropDest : DropAccepted;
      endcase
    endfunction

    function void drop(akm_cell_record record, drop_e reason);
      record.state  = StateDropped;
      record.reason = reason;
      ingress_count[record.item.ingress_port][reason]++;
    endfunction

    // the last beat of a cell was accepted
    function void sent(akm_cell item);
      akm_cell_record record;
      drop_e reason;
      if (!records.exists(item.tag)) begin
        fail($sformatf("sent cell tag %0d was never queued", item.tag));
        return;
      end
      record = records[item.tag];
      reason = expected_drop(item);
      if (reason != DropAccepted) begin
        drop(record, reason);
      end else begin
        record.state = StateWaiting;
        pending[item.ingress_port].push_back(item.tag);
      end
    endfunction

    // queue order inside a voq follows the buffer write cycle
    function void enqueue(int im, int voq, int tag, longint write_cycle);
      akm_queue_entry entry;
      int key;
      int position;
      key = im * (MaxPorts * MaxModules) + voq;
      entry = new();
      entry.tag = tag;
      entry.write_cycle = write_cycle;
      position = voq_queue[key].size();
      while (position > 0 && voq_queue[key][position-1].write_cycle > write_cycle) position--;
      voq_queue[key].insert(position, entry);
    endfunction

    // the oldest waiting cell of ingress port (im, port) was dropped at the VOQ limit
    function void limit_drop(int im, int port);
      int ingress_port;
      akm_cell_record record;
      ingress_port = im * n + port;
      if (pending[ingress_port].size() == 0) begin
        fail($sformatf("limit drop on port %0d with no waiting cell", ingress_port));
        return;
      end
      record = records[pending[ingress_port].pop_front()];
      if (!allow_limit_drops) begin
        fail($sformatf(
             "port %0d cell tag %0d dropped at the VOQ limit", ingress_port, record.item.tag));
      end
      drop(record, DropLimit);
    endfunction

    // admission of ingress port (im, port) into voq in a cycle with the given slot cycle
    function void admit(int im, int port, int voq, longint cycle, int slot_cycle);
      int ingress_port;
      int tag;
      int distance;
      akm_cell_record record;
      ingress_port = im * n + port;
      forever begin
        if (pending[ingress_port].size() == 0) begin
          fail($sformatf(
               "admission on port %0d into voq %0d with no waiting cell", ingress_port, voq));
          return;
        end
        tag = pending[ingress_port].pop_front();
        record = records[tag];
        if (record.voq == voq) break;
        if (!allow_limit_drops || exact_limit_drops) begin
          fail($sformatf(
               "port %0d cell tag %0d for voq %0d skipped, admission was for voq %0d",
               ingress_port,
               record.item.tag,
               record.voq,
               voq
               ));
        end
        drop(record, DropLimit);
      end
      record.state = StateAdmitted;
      ingress_count[ingress_port][DropAccepted]++;
      distance = (port - slot_cycle + SlotCycles) % SlotCycles;
      if (distance == 0) distance = SlotCycles;
      record.write_cycle = cycle + distance;
      enqueue(im, voq, record.item.tag, record.write_cycle);
    endfunction

    function void egress(akm_rx_cell rx);
      int tag;
      int key;
      akm_cell_record record;
      akm_cell_record head;
      akm_queue_entry entry;
      egress_count[rx.egress_port]++;
      if (rx.tuser) egress_user_count[rx.egress_port]++;
      if (rx.beats != CellBeats) begin
        fail($sformatf("egress port %0d delivered a cell of %0d beats", rx.egress_port, rx.beats));
      end
      if (rx.tuser) begin
        fail($sformatf("egress port %0d delivered a cell with tuser", rx.egress_port));
      end
      tag = tag_field(rx.data);
      if (!records.exists(tag)) begin
        fail($sformatf(
             "egress port %0d delivered an unknown cell (tag field %0d)", rx.egress_port, tag));
        return;
      end
      record = records[tag];
      if (record.item.data !== rx.data) begin
        fail($sformatf(
             "egress port %0d cell tag %0d data differs from the cell sent", rx.egress_port, tag));
      end
      if (record.item.egress_port != rx.egress_port) begin
        fail($sformatf(
             "cell tag %0d for egress port %0d left on port %0d",
             tag,
             record.item.egress_port,
             rx.egress_port
             ));
      end
      if (allow_limit_drops && !exact_limit_drops) realign(record);
      if (record.state != StateAdmitted) begin
        fail($sformatf(
             "egress port %0d cell tag %0d delivered in state %s",
             rx.egress_port,
             tag,
             record.state.name()
             ));
        return;
      end
      key = record.item.ingress_port / n * (MaxPorts * MaxModules) + record.voq;
      if (voq_queue[key].size() == 0 || voq_queue[key][0].tag != tag) begin
        head = voq_queue[key].size() ? records[voq_queue[key][0].tag] : null;
        fail($sformatf(
             "egress port %0d cell tag %0d (ingress %0d seq %0d) out of voq order, %s",
             rx.egress_port,
             tag,
             record.item.ingress_port,
             record.item.sequence_number,
             head == null ? "voq empty" : $sformatf(
                 "expected tag %0d (ingress %0d seq %0d)",
                 head.item.tag,
                 head.item.ingress_port,
                 head.item.sequence_number
             )
             ));
        for (int e = 0; e < voq_queue[key].size(); e++) begin
          if (voq_queue[key][e].tag == tag) begin
            voq_queue[key].delete(e);
            break;
          end
        end
      end else begin
        void'(voq_queue[key].pop_front());
      end
      record.state = StateDelivered;
      records.delete(tag);
      delivered++;
      if (rx.first_cycle - record.item.first_cycle > latency_worst) begin
        latency_worst = rx.first_cycle - record.item.first_cycle;
      end
      latency_sum += rx.first_cycle - record.item.first_cycle;
    endfunction

    // A limit drop followed by an admission of a later cell of the same port and voq looks
    // like the admission of the earlier cell. Cells of one port and voq leave in order, so a
    // delivered cell shows that the earlier ones were dropped, and the admissions of that port
    // and voq are handed on to the delivered cell and the ones after it.
    function void realign(akm_cell_record record);
      int port;
      int key;
      int slots[$];
      int tags[$];
      int next_slot;
      bit moved;
      akm_cell_record other;
      port  = record.item.ingress_port;
      key   = port / n * (MaxPorts * MaxModules) + record.voq;
      moved = record.state != StateAdmitted;
      for (int e = 0; e < voq_queue[key].size(); e++) begin
        if (!records.exists(voq_queue[key][e].tag)) continue;
        other = records[voq_queue[key][e].tag];
        if (other.item.ingress_port == port) begin
          slots.push_back(e);
          tags.push_back(other.item.tag);
          if (other.item.tag < record.item.tag) moved = 1;
        end
      end
      if (!moved) return;
      for (int w = 0; w < pending[port].size(); w++) begin
        other = records[pending[port][w]];
        if (other.voq == record.voq) tags.push_back(other.item.tag);
      end
      for (int w = limit_dropped[port].size() - 1; w >= 0; w--) begin
        other = records[limit_dropped[port][w]];
        if (other.voq == record.voq && other.item.tag >= record.item.tag) begin
          tags.push_back(other.item.tag);
          other.state = StateWaiting;
          ingress_count[port][DropLimit]--;
          limit_dropped[port].delete(w);
        end
      end
      tags.sort();
      for (int w = pending[port].size() - 1; w >= 0; w--) begin
        if (records[pending[port][w]].voq == record.voq) pending[port].delete(w);
      end
      next_slot = 0;
      foreach (tags[t]) begin
        other = records[tags[t]];
        if (other.item.tag < record.item.tag) begin
          drop(other, DropLimit);
        end else if (next_slot < slots.size()) begin
          voq_queue[key][slots[next_slot]].tag = other.item.tag;
          other.state = StateAdmitted;
          other.write_cycle = voq_queue[key][slots[next_slot]].write_cycle;
          next_slot++;
        end else begin
          int position;
          other.state = StateWaiting;
          position = pending[port].size();
          while (position > 0 && pending[port][position-1] > other.item.tag) position--;
          pending[port].insert(position, other.item.tag);
        end
      end
      if (next_slot < slots.size()) begin
        fail($sformatf(
             "port %0d has %0d admissions to voq %0d of IM %0d and no cell left for them",
             port,
             slots.size() - next_slot,
             record.voq,
             port / n
             ));
        for (int e = slots.size() - 1; e >= next_slot; e--) voq_queue[key].delete(slots[e]);
      end
    endfunction

    // everything inside the block is lost at a reset
    function void reset_all();
      foreach (records[tag]) begin
        if (records[tag].state inside {StateSending, StateWaiting, StateAdmitted}) begin
          records[tag].state = StateReset;
        end
      end
      foreach (pending[p]) pending[p].delete();
      foreach (limit_dropped[p]) limit_dropped[p].delete();
      foreach (voq_queue[q]) voq_queue[q].delete();
      clear_counts();
    endfunction

    function int outstanding();
      int count;
      count = 0;
      foreach (voq_queue[q]) count += voq_queue[q].size();
      return count;
    endfunction

    function int waiting();
      int count;
      count = 0;
      foreach (pending[p]) count += pending[p].size();
      return count;
    endfunction

    // cells left waiting at the end were dropped at the limit, if that can happen
    function void final_check();
      foreach (pending[p]) begin
        for (int e = 0; e < pending[p].size(); e++) begin
          if (allow_limit_drops && !exact_limit_drops) begin
            drop(records[pending[p][e]], DropLimit);
          end else begin
            fail($sformatf("port %0d cell tag %0d never admitted", p, pending[p][e]));
          end
        end
        pending[p].delete();
      end
      foreach (voq_queue[q]) begin
        for (int e = 0; e < voq_queue[q].size(); e++) begin
          fail($sformatf(
               "admitted cell tag %0d (im %0d voq %0d) never delivered",
               voq_queue[q][e].tag,
               q / (MaxPorts * MaxModules),
               q % (MaxPorts * MaxModules)
               ));
        end
      end
      foreach (records[tag]) begin
        if (records[tag].state == StateSending && records[tag].item.sent) begin
          fail($sformatf("cell tag %0d sent but never seen by the scoreboard", tag));
        end
      end
    endfunction

  endclass

endpackage
