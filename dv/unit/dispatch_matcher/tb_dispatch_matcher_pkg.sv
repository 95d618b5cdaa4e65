package tb_dispatch_matcher_pkg;
  import akm_pkg::*;

  localparam int KindLink = 0;
  localparam int KindVoq = 1;
  localparam int KindSlave = 2;
  localparam int PointerSets = 2;

  // phase-1 reference model of one IM
  class matcher_model;
    int modules;
    int ports;
    int links;
    int queues;
    bit master_slave;

    // pointers per set: P_L or P_ML per link, P_V per VOQ, P_SL at j*links + r
    int link_pointer   [PointerSets][];
    int voq_pointer    [PointerSets][];
    int slave_pointer  [PointerSets][];

    // phase 1 of slot s reads set s mod 2, and the boundary update at its end moves the other
    int phase1_set;

    // slot state
    bit eligible       [         ];
    bit link_enable    [         ];
    int last_iteration;
    bit link_matched   [         ];
    bit voq_granted    [         ];
    int last_grant     [         ];
    bit step_granting  [         ];

    function new(int modules, int ports, int links, int scheme);
      this.modules = modules;
      this.ports = ports;
      this.links = links;
      this.queues = modules * ports;
      this.master_slave = (scheme == int'(SchemeCmsd));
      foreach (link_pointer[set]) begin
        link_pointer[set]  = new[links];
        voq_pointer[set]   = new[queues];
        slave_pointer[set] = new[modules * links];
      end
      eligible = new[queues];
      link_enable = new[links];
      link_matched = new[links];
      voq_granted = new[queues];
      last_grant = new[links];
      step_granting = new[links];
      reset();
    endfunction

    function void reset();
      foreach (link_pointer[set, r]) link_pointer[set][r] = 0;
      foreach (voq_pointer[set, v]) voq_pointer[set][v] = 0;
      foreach (slave_pointer[set, s]) slave_pointer[set][s] = 0;
      phase1_set = 0;
      foreach (last_grant[r]) last_grant[r] = 0;
      foreach (eligible[v]) eligible[v] = 1'b0;
      foreach (link_enable[r]) link_enable[r] = 1'b0;
      last_iteration = 0;
      clear_slot();
    endfunction

    // slot number of the phase 1 that starts
    function void start_slot(int slot);
      phase1_set = slot % PointerSets;
      clear_slot();
    endfunction

    function void clear_slot();
      foreach (link_matched[r]) link_matched[r] = 1'b0;
      foreach (step_granting[r]) step_granting[r] = 1'b0;
      foreach (voq_granted[v]) voq_granted[v] = 1'b0;
    endfunction

    function int link_range();
      return master_slave ? modules : queues;
    endfunction

    // first requester at or after the pointer, wrapping to 0, or -1
    static function int round_robin(bit requests[], int pointer);
      int size = requests.size();
      for (int offset = 0; offset < size; offset++) begin
        int candidate = (pointer + offset) % size;
        if (requests[candidate]) return candidate;
      end
      return -1;
    endfunction

    function bit voq_available(int v);
      return eligible[v] && !voq_granted[v];
    endfunction

    function bit link_requesting(int r, int iteration);
      return link_enable[r] && !link_matched[r] && iteration <= last_iteration;
    endfunction

    // grant step of iteration t
    function void grant_step(int iteration);
      int granted[];
      granted = new[links];
      for (int r = 0; r < links; r++) begin
        granted[r] = -1;
        if (link_requesting(r, iteration)) begin
          if (master_slave) granted[r] = master_slave_grant(r);
          else granted[r] = link_grant(r);
        end
      end

      // a VOQ counts as matched from its grant step on
      for (int r = 0; r < links; r++) begin
        step_granting[r] = (granted[r] >= 0);
        if (granted[r] >= 0) begin
          last_grant[r] = granted[r];
          voq_granted[granted[r]] = 1'b1;
        end
      end
    endfunction

    function int link_grant(int r);
      bit requests[];
      requests = new[queues];
      for (int v = 0; v < queues; v++) requests[v] = voq_available(v);
      return round_robin(requests, link_pointer[phase1_set][r]);
    endfunction

    function int master_slave_grant(int r);
      bit groups [];
      bit members[];
      int group;
      int member;
      groups  = new[modules];
      members = new[ports];
      for (int j = 0; j < modules; j++) begin
        groups[j] = 1'b0;
        for (int h = 0; h < ports; h++) groups[j] |= voq_available(h * modules + j);
      end
      group = round_robin(groups, link_pointer[phase1_set][r]);
      if (group < 0) return -1;
      for (int h = 0; h < ports; h++) members[h] = voq_available(h * modules + group);
      member = round_robin(members, slave_pointer[phase1_set][group*links+r]);
      return member * modules + group;
    endfunction

    // accept step of the iteration whose grant step ran last
    function void accept_step();
      for (int v = 0; v < queues; v++) begin
        bit offers [];
        int chosen;
        offers = new[links];
        for (int r = 0; r < links; r++) offers[r] = step_granting[r] && last_grant[r] == v;
        chosen = round_robin(offers, voq_pointer[phase1_set][v]);
        if (chosen >= 0) link_matched[chosen] = 1'b1;
      end
      foreach (step_granting[r]) step_granting[r] = 1'b0;
    endfunction

    // pointer moves of the regular grants reported in cycle 7, which belong to the matching of
    // the previous slot and so to the set that phase 1 does not read in this slot
    function void boundary_update(bit grant_ok[], int grant_voq[]);
      int set = 1 - phase1_set;
      for (int r = 0; r < links; r++) begin
        if (grant_ok[r]) begin
          int v = grant_voq[r];
          int j = v % modules;
          int h = v / modules;
          if (master_slave) begin
            link_pointer[set][r] = (j + 1) % modules;
            slave_pointer[set][j*links+r] = (h + 1) % ports;
          end else begin
            link_pointer[set][r] = (v + 1) % queues;
          end
          voq_pointer[set][v] = (r + 1) % links;
        end
      end
    endfunction

    // indirect access
    function bit index_legal(int kind, int index);
      case (kind)
        KindLink:  return index < links;
        KindVoq:   return index < queues;
        KindSlave: return master_slave && (index / 8) < modules && (index % 8) < links;
        default:   return 1'b0;
      endcase
    endfunction

    function bit value_legal(int kind, logic [IndDataWidth-1:0] value);
      case (kind)
        KindLink:  return value < IndDataWidth'(link_range());
        KindVoq:   return value < IndDataWidth'(links);
        KindSlave: return value < IndDataWidth'(ports);
        default:   return 1'b0;
      endcase
    endfunction

    function int read(int set, int kind, int index);
      case (kind)
        KindLink:  return link_pointer[set][index];
        KindVoq:   return voq_pointer[set][index];
        KindSlave: return slave_pointer[set][(index/8)*links+index%8];
        default:   return 0;
      endcase
    endfunction

    function void write(int set, int kind, int index, int value);
      case (kind)
        KindLink:  link_pointer[set][index] = value;
        KindVoq:   voq_pointer[set][index] = value;
        KindSlave: slave_pointer[set][(index/8)*links+index%8] = value;
        default:   ;
      endcase
    endfunction
  endclass

endpackage
