module tb_dispatch_matcher
  import akm_pkg::*;
  import tb_dispatch_matcher_pkg::*;
#(
    parameter int Modules = 8,
    parameter int Ports = 8,
    parameter int Links = 8,
    parameter int ModuleIndex = 0,
    parameter int Scheme = 0
);

  localparam int Queues = Modules * Ports;
  localparam bit MasterSlave = (Scheme == int'(SchemeCmsd));
  localparam int LinkRange = MasterSlave ? Modules : Queues;
  localparam int CycleLimit = 400000;
  localparam int PrintLimit = 30;

  // clock and reset
  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  akm_match_if #(
      .Queues(Queues),
      .Links (Links)
  ) match ();
  akm_ctrl_if control ();
  akm_reg_if regs ();

  akm_dispatch_matcher #(
      .Modules(Modules),
      .Ports  (Ports),
      .Links  (Links),
      .Scheme (Scheme)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .module_index(ModuleWidth'(ModuleIndex)),
      .match       (match),
      .control     (control),
      .regs        (regs)
  );

  // results
  string test_name;
  int    cycle;
  int    slot;
  int    errors;
  int    cycles_run;
  int    slots_checked;
  int    matches_checked;
  int    later_matches;
  int    answers_checked;
  int    writes_taken;
  int    writes_refused;

  function automatic void fail(string message);
    errors++;
    if (errors <= PrintLimit) $error("slot %0d cycle %0d: %s", slot, cycle, message);
  endfunction

  // model and monitor state
  matcher_model model;

  typedef struct {
    bit                      valid;
    bit                      write;
    int                      set;
    int                      kind;
    int                      index;
    logic [IndDataWidth-1:0] data;
    bit                      error;
    logic [IndDataWidth-1:0] answer;
  } access_t;

  access_t                    first_stage;
  access_t                    second_stage;
  bit                         slot_clean;
  int                         clean_slots;
  bit                         drained_now;

  // per-cycle record of the current slot, and the model matching of the last slot
  logic    [       Links-1:0] seen_valid   [SlotCycles];
  int                         seen_voq     [SlotCycles] [Links];
  logic    [      Queues-1:0] seen_matched [SlotCycles];
  bit                         last_valid   [     Links];
  int                         last_voq     [     Links];
  logic                       answer_valid;
  logic                       answer_error;
  logic    [IndDataWidth-1:0] answer_data;

  function automatic logic addressed(logic valid, logic [IndAddrWidth-1:0] address);
    return valid && address[15:12] == IndMatcher && address[10:8] == 3'(ModuleIndex);
  endfunction

  function automatic void clear_pipeline();
    first_stage  = '{default: 0};
    second_stage = '{default: 0};
  endfunction

  // compare the outputs of this cycle with the model state
  function automatic void check_outputs(int c);
    for (int r = 0; r < Links; r++) begin
      if (match.match_valid[r] !== model.link_matched[r]) begin
        fail($sformatf(
             "match_valid[%0d] is %b, expected %b", r, match.match_valid[r], model.link_matched[r]
             ));
      end
      if (c != LastSlotCycle || model.link_matched[r]) begin
        if (int'(match.match_voq[r]) != model.last_grant[r] || $isunknown(match.match_voq[r])) begin
          fail($sformatf(
               "match_voq[%0d] is %0d, expected %0d%s",
               r,
               match.match_voq[r],
               model.last_grant[r],
               model.link_matched[r] ? "" : " (latest grant)"
               ));
        end
      end
    end
    for (int v = 0; v < Queues; v++) begin
      if (match.voq_matched[v] !== model.voq_granted[v]) begin
        fail($sformatf(
             "voq_matched[%0d] is %b, expected %b", v, match.voq_matched[v], model.voq_granted[v]));
      end
    end
  endfunction

  function automatic void record_outputs(int c);
    seen_valid[c]   = match.match_valid;
    seen_matched[c] = match.voq_matched;
    for (int r = 0; r < Links; r++) seen_voq[c][r] = int'(match.match_voq[r]);
  endfunction

  // the answer of the request two cycles back
  function automatic void check_answer();
    answer_valid = regs.rsp_valid;
    answer_error = regs.rsp_error;
    answer_data  = regs.rsp_rdata;
    if (!second_stage.valid) begin
      if (regs.rsp_valid !== 1'b0 || regs.rsp_error !== 1'b0 || regs.rsp_rdata !== '0) begin
        fail($sformatf(
             "answer without request: valid %b error %b data 0x%0h",
             regs.rsp_valid,
             regs.rsp_error,
             regs.rsp_rdata
             ));
      end
      return;
    end
    answers_checked++;
    if (regs.rsp_valid !== 1'b1 || regs.rsp_error !== second_stage.error
        || regs.rsp_rdata !== second_stage.answer) begin
      fail($sformatf(
           "%s set %0d kind %0d index %0d data 0x%0h: answer valid %b error %b data 0x%0h, expected error %b data 0x%0h",
           second_stage.write ? "write" : "read",
           second_stage.set,
           second_stage.kind,
           second_stage.index,
           second_stage.data,
           regs.rsp_valid,
           regs.rsp_error,
           regs.rsp_rdata,
           second_stage.error,
           second_stage.answer
           ));
    end
  endfunction

  // decide the request of the previous cycle against the state of this cycle
  function automatic bit decide_request();
    bit take = 1'b0;
    if (!first_stage.valid) return 1'b0;
    if (first_stage.write) begin
      take = model.index_legal(first_stage.kind, first_stage.index) &&
          model.value_legal(first_stage.kind, first_stage.data) && drained_now;
      first_stage.error = !take;
      first_stage.answer = '0;
      if (take) writes_taken++;
      else writes_refused++;
    end else if (model.index_legal(first_stage.kind, first_stage.index)) begin
      first_stage.error = 1'b0;
      first_stage.answer =
          IndDataWidth'(model.read(first_stage.set, first_stage.kind, first_stage.index));
    end else begin
      first_stage.error  = 1'b1;
      first_stage.answer = '0;
    end
    return take;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      model.reset();
      clear_pipeline();
      answer_valid = 1'b0;
      answer_error = 1'b0;
      answer_data  = '0;
      slot_clean   = 1'b1;
      clean_slots  = 0;
      foreach (last_valid[r]) last_valid[r] = 1'b0;
      cycle <= 0;
      slot  <= 0;
    end else begin
      automatic int c = cycle;
      automatic int t = c / 2;
      automatic bit take;
      automatic bit grant_ok  [];
      automatic int grant_voq [];

      // drain rule
      slot_clean  = ((c == 0) || slot_clean) && !control.ctrl.sched_enable;
      drained_now = slot_clean && clean_slots >= 2;

      check_answer();

      // phase 1
      if (c == 0) begin
        model.start_slot(slot);
        foreach (model.eligible[v]) model.eligible[v] = match.eligible[v];
        foreach (model.link_enable[r]) model.link_enable[r] = match.link_enable[r];
        model.last_iteration = int'(match.iterations_minus_one);
      end
      if (c % 2 == 1) begin
        automatic int earlier = 0;
        foreach (model.link_matched[r]) earlier += int'(model.link_matched[r]);
        model.accept_step();
        if (t > 0) begin
          foreach (model.link_matched[r]) later_matches += int'(model.link_matched[r]);
          later_matches -= earlier;
        end
      end
      check_outputs(c);
      record_outputs(c);
      if (c % 2 == 0) model.grant_step(t);

      // indirect access and boundary update
      take = decide_request();
      if (c == LastSlotCycle) begin
        grant_ok  = new[Links];
        grant_voq = new[Links];
        for (int r = 0; r < Links; r++) begin
          grant_ok[r]  = match.grant_ok[r];
          grant_voq[r] = int'(match.grant_voq[r]);
        end
        model.boundary_update(grant_ok, grant_voq);
        for (int r = 0; r < Links; r++) begin
          last_valid[r] = model.link_matched[r];
          last_voq[r]   = model.last_grant[r];
          matches_checked += int'(model.link_matched[r]);
        end
        slots_checked++;
      end
      if (take) begin
        model.write(first_stage.set, first_stage.kind, first_stage.index, int'(first_stage.data));
      end
      second_stage = first_stage;
      first_stage  = '{default: 0};
      if (addressed(regs.req_valid, regs.req_addr)) begin
        first_stage.valid = 1'b1;
        first_stage.write = regs.req_write;
        first_stage.set   = int'(regs.req_addr[11]);
        first_stage.kind  = int'(regs.req_addr[7:6]);
        first_stage.index = int'(regs.req_addr[5:0]);
        first_stage.data  = regs.req_wdata;
      end

      // slot end
      if (c == LastSlotCycle) begin
        if (!slot_clean) clean_slots = 0;
        else if (slot != 0) clean_slots++;
        slot <= slot + 1;
      end
      cycle <= (c + 1) % SlotCycles;
    end
  end

  // stimulus as the VOQ manager and register block drive it
  typedef struct {
    bit                      write;
    logic [IndAddrWidth-1:0] address;
    logic [IndDataWidth-1:0] data;
  } request_t;

  int                    reset_hold;
  int                    driven_cycle;
  bit                    sched_enable;
  bit                    enable_at_sample;
  int                    traffic_mode;
  int                    eligible_percent;
  int                    link_mode;
  int                    iterations_mode;
  int                    fixed_iterations;
  int                    grant_percent;
  int                    access_percent;
  bit                    noise;
  logic     [Queues-1:0] directed_eligible;
  logic     [ Links-1:0] directed_links;
  int                    directed_iterations;
  request_t              requests            [$];

  localparam int TrafficOff = 0;
  localparam int TrafficRandom = 1;
  localparam int TrafficDirected = 2;

  function automatic logic [IndAddrWidth-1:0] pointer_address(int set, int kind, int index);
    return {4'(IndMatcher), 1'(set), 3'(ModuleIndex), 2'(kind), 6'(index)};
  endfunction

  function automatic logic [Queues-1:0] random_eligible();
    logic [Queues-1:0] sample;
    int percent = eligible_percent;
    if (percent < 0) begin
      case ($urandom_range(
          5
      ))
        0: percent = 0;
        1: percent = 5;
        2: percent = 20;
        3: percent = 50;
        4: percent = 85;
        default: percent = 100;
      endcase
    end
    for (int v = 0; v < Queues; v++) sample[v] = ($urandom_range(99) < percent);
    return sample;
  endfunction

  function automatic logic [Links-1:0] random_links();
    logic [Links-1:0] mask;
    case (link_mode)
      0: mask = '1;
      default: begin
        case ($urandom_range(
            3
        ))
          0: mask = '1;
          1: mask = Links'($urandom());
          2: begin
            mask = '1;
            mask[$urandom_range(Links-1)] = 1'b0;
          end
          default: mask = Links'($urandom()) & Links'($urandom());
        endcase
      end
    endcase
    return mask;
  endfunction

  function automatic logic [IndAddrWidth-1:0] random_address();
    logic [IndAddrWidth-1:0] address;
    int kind = $urandom_range(3);
    int index;
    case ($urandom_range(
        9
    ))
      0: index = $urandom_range(63);
      default: begin
        if (kind == KindLink) index = $urandom_range(Links - 1);
        else if (kind == KindVoq) index = $urandom_range(Queues - 1);
        else index = 8 * $urandom_range(Modules - 1) + $urandom_range(Links - 1);
      end
    endcase
    address = pointer_address($urandom_range(1), kind, index);
    if ($urandom_range(19) == 0) address[10:8] = 3'($urandom());
    if ($urandom_range(19) == 0) address[15:12] = 4'($urandom());
    return address;
  endfunction

  function automatic logic [IndDataWidth-1:0] random_value(int kind);
    case ($urandom_range(
        7
    ))
      0: return $urandom();
      1: return {1'b1, 31'($urandom_range(7))};
      default: begin
        if (kind == KindLink) return $urandom_range(LinkRange - 1);
        if (kind == KindVoq) return $urandom_range(Links - 1);
        return $urandom_range(Ports - 1);
      end
    endcase
  endfunction

  task automatic drive_cycle();
    int c = cycle;
    rst = (reset_hold > 0);
    if (reset_hold > 0) reset_hold--;
    control.ctrl.sched_enable = sched_enable;
    control.ctrl.iterations_minus_one = IterationWidth'(directed_iterations);

    // slot sample, link mask and iteration count
    if (c == 0 || rst) begin
      if (rst || slot == 0 || !enable_at_sample || traffic_mode == TrafficOff) begin
        match.eligible = '0;
      end else if (traffic_mode == TrafficDirected) begin
        match.eligible = directed_eligible;
      end else begin
        match.eligible = random_eligible();
      end
      match.link_enable = (traffic_mode == TrafficDirected) ? directed_links : random_links();
      if (iterations_mode < 0) match.iterations_minus_one = IterationWidth'($urandom_range(3));
      else match.iterations_minus_one = IterationWidth'(iterations_mode);
    end else if (noise) begin
      match.iterations_minus_one = IterationWidth'($urandom());
    end
    if (c == LastSlotCycle) enable_at_sample = sched_enable;

    // regular grants of the previous matching
    match.grant_ok  = '0;
    match.grant_voq = '0;
    if (!rst && c == LastSlotCycle) begin
      for (int r = 0; r < Links; r++) begin
        match.grant_voq[r] = VoqWidth'(last_voq[r]);
        match.grant_ok[r]  = last_valid[r] && ($urandom_range(99) < grant_percent);
      end
    end else if (!rst && noise && sched_enable) begin
      for (int r = 0; r < Links; r++) begin
        match.grant_ok[r]  = 1'($urandom_range(1));
        match.grant_voq[r] = VoqWidth'($urandom());
      end
    end

    // indirect requests
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr  = '0;
    regs.req_wdata = '0;
    if (requests.size() > 0) begin
      request_t request = requests.pop_front();
      regs.req_valid = 1'b1;
      regs.req_write = request.write;
      regs.req_addr  = request.address;
      regs.req_wdata = request.data;
    end else if (access_percent > 0 && $urandom_range(99) < access_percent) begin
      regs.req_valid = 1'b1;
      regs.req_write = ($urandom_range(3) == 0);
      regs.req_addr  = random_address();
      regs.req_wdata = random_value(int'(regs.req_addr[7:6]));
    end else if (noise) begin
      regs.req_addr  = IndAddrWidth'($urandom());
      regs.req_wdata = $urandom();
      regs.req_write = 1'($urandom_range(1));
    end
  endtask

  // every cycle is driven once, at its falling edge
  task automatic step();
    @(negedge clk);
    drive_cycle();
    driven_cycle = rst ? LastSlotCycle : cycle;
    cycles_run++;
    if (cycles_run > CycleLimit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", CycleLimit));
      finish_test();
    end
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  // the next step drives slot cycle c
  task automatic before_cycle(int c);
    while (driven_cycle != (c + SlotCycles - 1) % SlotCycles) step();
  endtask

  task automatic to_cycle(int c);
    before_cycle(c);
    step();
  endtask

  task automatic apply_reset(int length);
    reset_hold = length;
    steps(length);
  endtask

  task automatic reset_state();
    traffic_mode = TrafficOff;
    link_mode = 0;
    iterations_mode = 3;
    directed_iterations = 3;
    grant_percent = 0;
    access_percent = 0;
    noise = 1'b0;
    eligible_percent = -1;
    sched_enable = 1'b1;
    enable_at_sample = 1'b0;
    requests.delete();
  endtask

  // one access, driven by the next step, with its answer two cycles later
  task automatic access (input bit write, input logic [IndAddrWidth-1:0] address,
                         input logic [IndDataWidth-1:0] data, output logic valid,
                         output logic error, output logic [IndDataWidth-1:0] answer);
    requests.push_back('{write: write, address: address, data: data});
    steps(3);
    @(posedge clk);
    #1;
    valid  = answer_valid;
    error  = answer_error;
    answer = answer_data;
  endtask

  task automatic expect_access(input bit write, input int set, input int kind, input int index,
                               input logic [IndDataWidth-1:0] data, input bit error_expected,
                               input logic [IndDataWidth-1:0] answer_expected, input string what);
    logic valid;
    logic error;
    logic [IndDataWidth-1:0] answer;
    access (write, pointer_address(set, kind, index), data, valid, error, answer);
    if (valid !== 1'b1 || error !== error_expected || answer !== answer_expected) begin
      fail($sformatf(
           "%s: %s set %0d kind %0d index %0d data 0x%0h answered valid %b error %b data 0x%0h, expected error %b data 0x%0h",
           what,
           write ? "write" : "read",
           set,
           kind,
           index,
           data,
           valid,
           error,
           answer,
           error_expected,
           answer_expected
           ));
    end
  endtask

  task automatic expect_read(int set, int kind, int index, int value, string what);
    expect_access(1'b0, set, kind, index, '0, 1'b0, IndDataWidth'(value), what);
  endtask

  task automatic expect_write(int set, int kind, int index, logic [IndDataWidth-1:0] value,
                              bit taken, string what);
    expect_access(1'b1, set, kind, index, value, !taken, '0, what);
  endtask

  // software preloads both sets alike
  task automatic expect_write_both(int kind, int index, logic [IndDataWidth-1:0] value, bit taken,
                                   string what);
    for (int set = 0; set < PointerSets; set++) expect_write(set, kind, index, value, taken, what);
  endtask

  task automatic expect_read_both(int kind, int index, int value, string what);
    for (int set = 0; set < PointerSets; set++) expect_read(set, kind, index, value, what);
  endtask

  task automatic expect_silent(logic [IndAddrWidth-1:0] address, bit write, string what);
    logic valid;
    logic error;
    logic [IndDataWidth-1:0] answer;
    access (write, address, 32'h1, valid, error, answer);
    if (valid !== 1'b0 || error !== 1'b0 || answer !== '0) begin
      fail($sformatf(
           "%s: address 0x%0h answered valid %b error %b data 0x%0h",
           what,
           address,
           valid,
           error,
           answer
           ));
    end
  endtask

  // disable the scheduler at the next slot boundary and wait until writes are taken
  task automatic drain();
    before_cycle(0);
    sched_enable = 1'b0;
    step();
    do to_cycle(0); while (clean_slots < 2);
  endtask

  task automatic resume();
    before_cycle(0);
    sched_enable = 1'b1;
    step();
  endtask

  // pointers of every kind, each written with a random legal value, in each set on its own or
  // in both sets alike
  task automatic preload_random(bit alike);
    int value;
    for (int set = 0; set < PointerSets; set++) begin
      for (int r = 0; r < Links; r++) begin
        value = (alike && set > 0) ? model.read(0, KindLink, r) : $urandom_range(LinkRange - 1);
        expect_write(set, KindLink, r, value, 1'b1, "random preload");
      end
      for (int v = 0; v < Queues; v++) begin
        value = (alike && set > 0) ? model.read(0, KindVoq, v) : $urandom_range(Links - 1);
        expect_write(set, KindVoq, v, value, 1'b1, "random preload");
      end
      if (MasterSlave) begin
        for (int j = 0; j < Modules; j++) begin
          for (int r = 0; r < Links; r++) begin
            value = (alike && set > 0) ? model.read(0, KindSlave, 8 * j + r) :
                $urandom_range(Ports - 1);
            expect_write(set, KindSlave, 8 * j + r, value, 1'b1, "random preload");
          end
        end
      end
    end
  endtask

  // every pointer of both sets read back, against the model, with the pointers held still
  task automatic read_all();
    traffic_mode  = TrafficOff;
    grant_percent = 0;
    for (int set = 0; set < PointerSets; set++) begin
      for (int r = 0; r < Links; r++) begin
        expect_read(set, KindLink, r, model.read(set, KindLink, r), "read back");
      end
      for (int v = 0; v < Queues; v++) begin
        expect_read(set, KindVoq, v, model.read(set, KindVoq, v), "read back");
      end
      if (MasterSlave) begin
        for (int j = 0; j < Modules; j++) begin
          for (int r = 0; r < Links; r++) begin
            expect_read(set, KindSlave, 8 * j + r, model.read(set, KindSlave, 8 * j + r),
                        "read back");
          end
        end
      end
    end
  endtask

  task automatic random_traffic(int slot_count, int drain_every);
    link_mode = 1;
    iterations_mode = fixed_iterations;
    noise = 1'b1;
    for (int s = 0; s < slot_count; s++) begin
      traffic_mode   = TrafficRandom;
      grant_percent  = ($urandom_range(3) == 0) ? 100 : $urandom_range(100);
      access_percent = ($urandom_range(4) == 0) ? 30 : 3;
      to_cycle(0);
      if (drain_every > 0 && s % drain_every == drain_every - 1) begin
        access_percent = 0;
        drain();
        preload_random(1'b0);
        read_all();
        resume();
      end
    end
    access_percent = 0;
  endtask

  // worked examples of the reference, section 3, at n = m = k = 3
  task automatic example_slots(logic [Queues-1:0] sample, logic [Queues-1:0] remaining,
                               int iterations_minus_one, output int matching_set);
    resume();
    traffic_mode = TrafficDirected;
    directed_eligible = sample;
    directed_links = '1;
    iterations_mode = iterations_minus_one;
    directed_iterations = iterations_minus_one;
    grant_percent = 100;
    to_cycle(0);
    matching_set = slot % PointerSets;

    // one cell per VOQ, so the matched VOQs leave the next sample
    directed_eligible = remaining;
    to_cycle(0);
  endtask

  // every request of the example is granted in the next slot, and nothing after that
  task automatic example_grants();
    to_cycle(0);
    grant_percent = 0;
    traffic_mode  = TrafficOff;
  endtask

  function automatic void expect_cycle(int c, logic [Links-1:0] valid, logic [Queues-1:0] matched,
                                       int voq[3], logic [Links-1:0] voq_checked, string what);
    if (seen_valid[c] !== valid) begin
      fail($sformatf("%s cycle %0d: match_valid %b, expected %b", what, c, seen_valid[c], valid));
    end
    if (seen_matched[c] !== matched) begin
      fail($sformatf("%s cycle %0d: voq_matched %b, expected %b", what, c, seen_matched[c], matched
           ));
    end
    for (int r = 0; r < 3; r++) begin
      if (voq_checked[r] && seen_voq[c][r] != voq[r]) begin
        fail($sformatf(
             "%s cycle %0d: match_voq[%0d] %0d, expected %0d", what, c, r, seen_voq[c][r], voq[r]));
      end
    end
  endfunction

  function automatic int pick(int first, int second, int third);
    case ($urandom_range(
        2
    ))
      0: return first;
      1: return second;
      default: return third;
    endcase
  endfunction

  task automatic crrd_example(int iterations_minus_one, bit smallest);
    int link_start[3];
    int voq_zero;
    int voq_four;
    int voq_six;
    int moved;
    int kept;
    string what = $sformatf("crrd example, %0d iterations", iterations_minus_one + 1);

    reset_state();
    apply_reset(3);
    drain();
    if (smallest) begin
      link_start = '{0, 0, 1};
      voq_zero = 0;
      voq_four = 0;
      voq_six = 0;
      expect_write_both(KindLink, 2, 1, 1'b1, what);
    end else begin
      preload_random(1'b1);
      link_start = '{pick(7, 8, 0), pick(7, 8, 0), pick(1, 2, 3)};
      voq_zero = pick(0, 2, 0);
      voq_four = model.read(0, KindVoq, 4);
      voq_six = model.read(0, KindVoq, 6);
      for (int r = 0; r < 3; r++) expect_write_both(KindLink, r, link_start[r], 1'b1, what);
      expect_write_both(KindVoq, 0, voq_zero, 1'b1, what);
    end
    for (int r = 0; r < 3; r++) expect_read_both(KindLink, r, link_start[r], what);
    expect_read_both(KindVoq, 0, voq_zero, what);

    // figure 2: VOQ(i,0), (i,3), (i,4) and (i,6) request every link arbiter
    example_slots(Queues'(9'b001011001),
                  (iterations_minus_one == 0) ? Queues'(9'b001010000) : Queues'(9'b001000000),
                  iterations_minus_one, moved);
    kept = 1 - moved;

    // figure 3: L(i,0), L(i,1), L(i,2) grant VOQ 0, 0, 3
    // figure 4: VOQ(i,0) accepts L(i,0) and VOQ(i,3) accepts L(i,2)
    expect_cycle(1, 3'b101, Queues'(9'b000001001), '{0, 0, 3}, 3'b111, what);
    if (iterations_minus_one == 0) begin
      expect_cycle(7, 3'b101, Queues'(9'b000001001), '{0, 0, 3}, 3'b101, what);
    end else begin
      expect_cycle(3, 3'b111, Queues'(9'b000011001), '{0, 4, 3}, 3'b111, what);
      expect_cycle(7, 3'b111, Queues'(9'b000011001), '{0, 4, 3}, 3'b111, what);
    end
    example_grants();

    // P_L one past v and P_V one past r, in the set of the example's matching only
    expect_read(moved, KindLink, 0, 1, what);
    expect_read(moved, KindVoq, 0, 1, what);
    expect_read(moved, KindLink, 2, 4, what);
    expect_read(moved, KindVoq, 3, 0, what);
    if (iterations_minus_one == 0) begin
      expect_read(moved, KindLink, 1, link_start[1], what);
      expect_read(moved, KindVoq, 4, voq_four, what);
    end else begin
      expect_read(moved, KindLink, 1, 5, what);
      expect_read(moved, KindVoq, 4, 2, what);
    end
    expect_read(moved, KindVoq, 6, voq_six, what);
    for (int r = 0; r < 3; r++) expect_read(kept, KindLink, r, link_start[r], what);
    expect_read(kept, KindVoq, 0, voq_zero, what);
    expect_read(kept, KindVoq, 4, voq_four, what);
    expect_read(kept, KindVoq, 6, voq_six, what);
  endtask

  task automatic cmsd_example(int iterations_minus_one, bit smallest);
    int master_start[3];
    int slave_start[2];
    int voq_zero;
    int voq_three;
    int moved;
    int kept;
    string what = $sformatf("cmsd example, %0d iterations", iterations_minus_one + 1);

    reset_state();
    apply_reset(3);
    drain();
    if (smallest) begin
      master_start = '{0, 0, 1};
      slave_start = '{0, 0};
      voq_zero = 0;
      voq_three = 0;
      expect_write_both(KindLink, 2, 1, 1'b1, what);
    end else begin
      preload_random(1'b1);
      master_start = '{pick(2, 0, 2), pick(2, 0, 0), 1};
      slave_start = '{pick(2, 0, 2), pick(2, 0, 0)};
      voq_zero = pick(0, 2, 0);
      voq_three = model.read(0, KindVoq, 3);
      for (int r = 0; r < 3; r++) expect_write_both(KindLink, r, master_start[r], 1'b1, what);
      expect_write_both(KindSlave, 0, slave_start[0], 1'b1, what);
      expect_write_both(KindSlave, 1, slave_start[1], 1'b1, what);
      expect_write_both(KindVoq, 0, voq_zero, 1'b1, what);
    end
    for (int r = 0; r < 3; r++) expect_read_both(KindLink, r, master_start[r], what);
    expect_read_both(KindSlave, 0, slave_start[0], what);
    expect_read_both(KindSlave, 1, slave_start[1], what);
    expect_read_both(KindVoq, 0, voq_zero, what);

    // figure 5: VOQ(i,0,0), (i,0,1) and (i,1,2), so G(i,0) and G(i,1) request every ML
    example_slots(Queues'(9'b010001001), (iterations_minus_one == 0) ? Queues'(9'b000001000) : '0,
                  iterations_minus_one, moved);
    kept = 1 - moved;

    // figure 6: ML(i,0), ML(i,1), ML(i,2) take G(i,0), G(i,0), G(i,1), and their SLs
    // grant VOQ(i,0,0), VOQ(i,0,0), VOQ(i,1,2); figure 7: VOQ(i,0,0) accepts L(i,0)
    expect_cycle(1, 3'b101, Queues'(9'b010000001), '{0, 0, 7}, 3'b111, what);
    if (iterations_minus_one == 0) begin
      expect_cycle(7, 3'b101, Queues'(9'b010000001), '{0, 0, 7}, 3'b101, what);
    end else begin
      expect_cycle(3, 3'b111, Queues'(9'b010001001), '{0, 3, 7}, 3'b111, what);
      expect_cycle(7, 3'b111, Queues'(9'b010001001), '{0, 3, 7}, 3'b111, what);
    end
    example_grants();

    // P_ML one past j, P_SL one past h, P_V one past r, in the set of the example's matching only
    expect_read(moved, KindLink, 0, 1, what);
    expect_read(moved, KindSlave, 0, 1, what);
    expect_read(moved, KindVoq, 0, 1, what);
    expect_read(moved, KindLink, 2, 2, what);
    expect_read(moved, KindSlave, 8 * 1 + 2, 0, what);
    expect_read(moved, KindVoq, 7, 0, what);
    if (iterations_minus_one == 0) begin
      expect_read(moved, KindLink, 1, master_start[1], what);
      expect_read(moved, KindSlave, 1, slave_start[1], what);
      expect_read(moved, KindVoq, 3, voq_three, what);
    end else begin
      expect_read(moved, KindLink, 1, 1, what);
      expect_read(moved, KindSlave, 1, 2, what);
      expect_read(moved, KindVoq, 3, 2, what);
    end
    for (int r = 0; r < 3; r++) expect_read(kept, KindLink, r, master_start[r], what);
    expect_read(kept, KindSlave, 0, slave_start[0], what);
    expect_read(kept, KindSlave, 1, slave_start[1], what);
    expect_read(kept, KindVoq, 0, voq_zero, what);
    expect_read(kept, KindVoq, 3, voq_three, what);
  endtask

  // Set alternation. Set 0 and set 1 are preloaded so that, with every VOQ eligible and one
  // iteration, L(i,0) and L(i,1) grant the same VOQ, which accepts by its own set's P_V: VOQ 0
  // takes L(i,1) on set 0, and VOQ Q-1 takes L(i,0) on set 1. Link r >= 2 takes VOQ r on set 0
  // and VOQ Q-1-r on set 1. Two consecutive matchings run on the two sets, and only one of them
  // is granted, which must move its own set alone.
  function automatic int alternation_voq(int set, int r);
    if (set == 0) return (r == 0) ? -1 : ((r == 1) ? 0 : r);
    return (r == 1) ? -1 : ((r == 0) ? Queues - 1 : Queues - 1 - r);
  endfunction

  function automatic int alternation_link_start(int set, int r);
    int first = (set == 0) ? 0 : Queues - 1;
    int voq = (r < 2) ? first : alternation_voq(set, r);
    return MasterSlave ? voq % Modules : voq;
  endfunction

  function automatic int alternation_voq_start(int set, int v);
    bit target = (v == 0) || (v == Queues - 1);
    if (set == 0) return target ? 1 : 0;
    return target ? 0 : Links - 1;
  endfunction

  task automatic set_alternation(int rounds);
    int expected_link[PointerSets][];
    int expected_voq[PointerSets][];
    int expected_slave[PointerSets][];
    int first_set;
    int granted;
    int voq;
    string what;

    reset_state();
    apply_reset(3);
    foreach (expected_link[set]) begin
      expected_link[set]  = new[Links];
      expected_voq[set]   = new[Queues];
      expected_slave[set] = new[8 * Modules];
    end

    for (int round = 0; round < rounds; round++) begin
      first_set = round % PointerSets;
      granted = (round / PointerSets) % 2;
      what = $sformatf("set alternation, first matching on set %0d, matching %0d granted",
                       first_set, granted + 1);

      // preload
      drain();
      for (int set = 0; set < PointerSets; set++) begin
        for (int r = 0; r < Links; r++) expected_link[set][r] = alternation_link_start(set, r);
        for (int v = 0; v < Queues; v++) expected_voq[set][v] = alternation_voq_start(set, v);
        for (int j = 0; j < Modules; j++) begin
          for (int r = 0; r < Links; r++) expected_slave[set][8*j+r] = (set == 0) ? 0 : Ports - 1;
        end
        for (int r = 0; r < Links; r++) begin
          expect_write(set, KindLink, r, expected_link[set][r], 1'b1, what);
        end
        for (int v = 0; v < Queues; v++) begin
          expect_write(set, KindVoq, v, expected_voq[set][v], 1'b1, what);
        end
        if (MasterSlave) begin
          for (int j = 0; j < Modules; j++) begin
            for (int r = 0; r < Links; r++) begin
              expect_write(set, KindSlave, 8 * j + r, expected_slave[set][8*j+r], 1'b1, what);
            end
          end
        end
      end

      // two consecutive matchings from the chosen set on, with every VOQ eligible
      directed_eligible = '1;
      directed_links = '1;
      iterations_mode = 0;
      directed_iterations = 0;
      grant_percent = 0;
      resume();
      if ((slot + 1) % PointerSets != first_set) to_cycle(0);
      traffic_mode = TrafficDirected;
      to_cycle(0);
      for (int matching = 0; matching < 2; matching++) begin
        if (slot % PointerSets != (first_set + matching) % PointerSets) begin
          fail($sformatf("%s: matching %0d runs in slot %0d", what, matching + 1, slot));
        end

        // cycle 7 of this slot carries the grants of the previous matching
        grant_percent = (matching == granted + 1) ? 100 : 0;
        if (matching == 1) traffic_mode = TrafficOff;
        to_cycle(0);
        for (int r = 0; r < Links; r++) begin
          voq = alternation_voq((first_set + matching) % PointerSets, r);
          if (seen_valid[LastSlotCycle][r] !== (voq >= 0)
              || (voq >= 0 && seen_voq[LastSlotCycle][r] != voq)) begin
            fail($sformatf(
                 "%s: matching %0d link %0d matched %b to VOQ %0d, expected %0d",
                 what,
                 matching + 1,
                 r,
                 seen_valid[LastSlotCycle][r],
                 seen_voq[LastSlotCycle][r],
                 voq
                 ));
          end
        end
      end
      grant_percent = (granted == 1) ? 100 : 0;
      to_cycle(0);
      grant_percent = 0;
      to_cycle(0);

      // the granted matching moves its own set, by the update rule
      begin
        int set = (first_set + granted) % PointerSets;
        for (int r = 0; r < Links; r++) begin
          voq = alternation_voq(set, r);
          if (voq >= 0) begin
            if (MasterSlave) begin
              expected_link[set][r] = (voq % Modules + 1) % Modules;
              expected_slave[set][8*(voq%Modules)+r] = (voq / Modules + 1) % Ports;
            end else begin
              expected_link[set][r] = (voq + 1) % Queues;
            end
            expected_voq[set][voq] = (r + 1) % Links;
          end
        end
      end

      drain();
      for (int set = 0; set < PointerSets; set++) begin
        for (int r = 0; r < Links; r++) begin
          expect_read(set, KindLink, r, expected_link[set][r], what);
        end
        for (int v = 0; v < Queues; v++) begin
          expect_read(set, KindVoq, v, expected_voq[set][v], what);
        end
        if (MasterSlave) begin
          for (int j = 0; j < Modules; j++) begin
            for (int r = 0; r < Links; r++) begin
              expect_read(set, KindSlave, 8 * j + r, expected_slave[set][8*j+r], what);
            end
          end
        end
      end
    end
    read_all();
  endtask

  // indirect access rules
  task automatic pointer_access();
    string what;
    int value;
    reset_state();
    apply_reset(3);

    what = "after reset";
    for (int set = 0; set < PointerSets; set++) begin
      for (int r = 0; r < Links; r++) expect_read(set, KindLink, r, 0, what);
      for (int v = 0; v < Queues; v++) expect_read(set, KindVoq, v, 0, what);
      if (MasterSlave) begin
        for (int j = 0; j < Modules; j++) begin
          for (int r = 0; r < Links; r++) expect_read(set, KindSlave, 8 * j + r, 0, what);
        end
      end
    end

    what = "illegal index";
    for (int set = 0; set < PointerSets; set++) begin
      expect_access(1'b0, set, 3, 0, '0, 1'b1, '0, what);
      expect_access(1'b0, set, 3, 5, '0, 1'b1, '0, what);
      expect_access(1'b0, set, KindLink, 63, '0, 1'b1, '0, what);
      expect_access(1'b0, set, KindLink, Links, '0, 1'b1, '0, what);
      if (Queues < 64) expect_access(1'b0, set, KindVoq, Queues, '0, 1'b1, '0, what);
      if (!MasterSlave) begin
        expect_access(1'b0, set, KindSlave, 0, '0, 1'b1, '0, what);
      end else begin
        if (Links < 8) expect_access(1'b0, set, KindSlave, Links, '0, 1'b1, '0, what);
        if (Modules < 8) expect_access(1'b0, set, KindSlave, 8 * Modules, '0, 1'b1, '0, what);
      end
    end

    what = "not addressed";
    expect_silent({4'(IndVoq), 1'b0, 3'(ModuleIndex), 8'h40}, 1'b0, what);
    expect_silent({4'(IndVoq), 1'b1, 3'(ModuleIndex), 8'h40}, 1'b0, what);
    expect_silent({4'(IndMatcher), 1'b0, 3'(ModuleIndex + 1), 8'h40}, 1'b0, what);
    expect_silent({4'(IndMatcher), 1'b1, 3'(ModuleIndex + 1), 8'h40}, 1'b1, what);

    what = "write while running";
    for (int set = 0; set < PointerSets; set++) begin
      expect_write(set, KindLink, 0, 1, 1'b0, what);
      expect_write(set, KindVoq, 0, 1, 1'b0, what);
      expect_read(set, KindLink, 0, 0, what);
      expect_read(set, KindVoq, 0, 0, what);
    end

    // disabled from slot X on: a decision in cycle 7 of X+1 is refused, in cycle 0 of X+2 taken
    before_cycle(0);
    sched_enable = 1'b0;
    step();
    to_cycle(0);
    before_cycle(6);
    requests.push_back('{1'b1, pointer_address(1, KindLink, 0), 32'd1});
    requests.push_back('{1'b1, pointer_address(1, KindLink, 1), 32'd1});
    steps(2);
    expect_read(1, KindLink, 0, 0, "write decided in the last cycle before the drain");
    expect_read(1, KindLink, 1, 1, "write decided in the first drained cycle");
    expect_read(0, KindLink, 1, 0, "other set of a write decided in the first drained cycle");

    what = "drained";
    for (int set = 0; set < PointerSets; set++) begin
      for (int r = 0; r < Links; r++) begin
        value = (r + 3 + 2 * set) % LinkRange;
        expect_write(set, KindLink, r, value, 1'b1, what);
        expect_read(set, KindLink, r, value, what);
      end
      for (int v = 0; v < Queues; v++) begin
        value = (v + 1 + set) % Links;
        expect_write(set, KindVoq, v, value, 1'b1, what);
        expect_read(set, KindVoq, v, value, what);
      end
      if (MasterSlave) begin
        for (int j = 0; j < Modules; j++) begin
          for (int r = 0; r < Links; r++) begin
            value = (j + r + 1 + set) % Ports;
            expect_write(set, KindSlave, 8 * j + r, value, 1'b1, what);
            expect_read(set, KindSlave, 8 * j + r, value, what);
          end
        end
      end
    end
    read_all();

    what = "value out of range";
    for (int set = 0; set < PointerSets; set++) begin
      expect_write(set, KindLink, 0, LinkRange, 1'b0, what);
      expect_write(set, KindLink, 0, 32'h8000_0000 | 32'd1, 1'b0, what);
      expect_write(set, KindLink, 0, 32'h0001_0000, 1'b0, what);
      expect_write(set, KindVoq, 1, Links, 1'b0, what);
      expect_write(set, KindVoq, 1, 32'hFFFF_FFFF, 1'b0, what);
      if (MasterSlave) begin
        expect_write(set, KindSlave, 0, Ports, 1'b0, what);
        expect_write(set, KindSlave, 0, 32'h4000_0000, 1'b0, what);
      end
      expect_read(set, KindLink, 0, (3 + 2 * set) % LinkRange, what);
      expect_read(set, KindVoq, 1, model.read(set, KindVoq, 1), what);
      if (MasterSlave) expect_read(set, KindSlave, 0, (1 + set) % Ports, what);
      expect_write(set, KindLink, 0, LinkRange - 1, 1'b1, what);
      expect_write(set, KindVoq, 1, Links - 1, 1'b1, what);
      expect_read(set, KindLink, 0, LinkRange - 1, what);
      expect_read(set, KindVoq, 1, Links - 1, what);
    end

    what = "write to an illegal index";
    for (int set = 0; set < PointerSets; set++) begin
      expect_access(1'b1, set, 3, 0, 32'd0, 1'b1, '0, what);
      expect_access(1'b1, set, KindLink, Links, 32'd0, 1'b1, '0, what);
      if (Queues < 64) expect_access(1'b1, set, KindVoq, Queues, 32'd0, 1'b1, '0, what);
      if (!MasterSlave) expect_access(1'b1, set, KindSlave, 0, 32'd0, 1'b1, '0, what);
      else if (Links < 8) expect_access(1'b1, set, KindSlave, Links, 32'd0, 1'b1, '0, what);
    end

    // the enable returns at slot Y: a decision in cycle 7 of Y-1 is taken, in cycle 0 of Y refused
    value = model.read(1, KindVoq, 2);
    before_cycle(6);
    requests.push_back('{1'b1, pointer_address(0, KindVoq, 2), 32'(4 % Links)});
    requests.push_back('{1'b1, pointer_address(1, KindVoq, 2), 32'((value + 1) % Links)});
    steps(2);
    sched_enable = 1'b1;
    step();
    expect_read(0, KindVoq, 2, 4 % Links, "write decided in the last drained cycle");
    expect_read(1, KindVoq, 2, value, "write decided in the cycle the enable returns");

    // one clean slot is not enough
    before_cycle(0);
    sched_enable = 1'b0;
    step();
    before_cycle(0);
    sched_enable = 1'b1;
    step();
    before_cycle(0);
    sched_enable = 1'b0;
    step();
    before_cycle(0);
    expect_write(0, KindVoq, 4, 0, 1'b0, "write after one clean slot");
    expect_write(1, KindVoq, 4, 0, 1'b0, "write after one clean slot");

    // a disable in mid-slot leaves that slot unclean
    before_cycle(0);
    sched_enable = 1'b1;
    step();
    before_cycle(3);
    sched_enable = 1'b0;
    step();
    to_cycle(0);
    before_cycle(7);
    expect_write(0, KindVoq, 4, 6 % Links, 1'b0,
                 "write decided at the start of the second slot off");
    before_cycle(7);
    expect_write(0, KindVoq, 5, 7 % Links, 1'b1,
                 "write decided at the start of the third slot off");
    expect_read(0, KindVoq, 4, 5 % Links, "after the mid-slot disable");
    expect_read(0, KindVoq, 5, 7 % Links, "after the mid-slot disable");

    // an enable pulse of one cycle restarts the count
    before_cycle(4);
    sched_enable = 1'b1;
    step();
    sched_enable = 1'b0;
    step();
    expect_write(0, KindVoq, 6, 8 % Links, 1'b0, "write in the slot of an enable pulse");
    before_cycle(0);
    expect_write(0, KindVoq, 6, 8 % Links, 1'b0, "write one clean slot after an enable pulse");
    before_cycle(0);
    expect_write(0, KindVoq, 6, 8 % Links, 1'b1, "write two clean slots after an enable pulse");
    expect_read(0, KindVoq, 6, 8 % Links, "after the enable pulse");

    // a write decided in every slot cycle lands in the set it names and leaves the other
    for (int c = 0; c < SlotCycles; c++) begin
      for (int set = 0; set < PointerSets; set++) begin
        what  = $sformatf("write to set %0d decided in slot cycle %0d", set, c);
        value = model.read(set, KindVoq, c % Queues);
        before_cycle((c + SlotCycles - 1) % SlotCycles);
        requests.push_back('{1'b1, pointer_address(set, KindVoq, c % Queues),
                           32'((value + 1) % Links)});
        steps(3);
        expect_read(set, KindVoq, c % Queues, (value + 1) % Links, what);
        expect_read(1 - set, KindVoq, c % Queues, model.read(1 - set, KindVoq, c % Queues), what);
      end
    end

    // matching from the written state
    resume();
    random_traffic(40, 0);
    read_all();
  endtask

  // reset in mid-operation and an access in the first cycle after it
  task automatic reset_checks();
    int length;
    reset_state();
    apply_reset(3);
    for (int round = 0; round < 2 * SlotCycles; round++) begin
      random_traffic(20 + $urandom_range(20), 0);

      // a read just before the reset and a write in its first cycle, both dropped
      before_cycle(round % SlotCycles);
      requests.push_back('{1'b0, pointer_address(round % 2, KindLink, 0), 32'd0});
      requests.push_back('{1'b1, pointer_address(round % 2, KindLink, 0), 32'd0});
      step();
      length = 1 + $urandom_range(2);
      reset_hold = length;
      if (round % 3 == 0) sched_enable = 1'b0;
      steps(length);
      reset_state();
      if (round % 3 == 0) sched_enable = 1'b0;

      // accesses in the first two cycles after reset
      before_cycle(0);
      requests.push_back('{1'b0, pointer_address(round % 2, KindLink, round % Links), 32'd0});
      requests.push_back('{1'b1, pointer_address(1 - round % 2, KindVoq, round % Queues), 32'd1});
      step();
      if (cycle != 0 || slot != 0) fail("first cycle after reset is not cycle 0 of slot 0");
      steps(2);
      @(posedge clk);
      #1;
      if (answer_valid !== 1'b1 || answer_error !== 1'b0 || answer_data !== '0) begin
        fail($sformatf(
             "read in the first cycle after reset answered valid %b error %b data 0x%0h",
             answer_valid,
             answer_error,
             answer_data
             ));
      end
      step();
      @(posedge clk);
      #1;
      if (answer_valid !== 1'b1 || answer_error !== 1'b1 || answer_data !== '0) begin
        fail($sformatf(
             "write in the second cycle after reset answered valid %b error %b data 0x%0h",
             answer_valid,
             answer_error,
             answer_data
             ));
      end

      // slot 0 after reset never counts toward the drain
      if (round % 3 == 0) begin
        to_cycle(0);
        before_cycle(7);
        if (slot != 1) fail($sformatf("drain check expected in slot 1, now slot %0d", slot));
        expect_write(round % 2, KindVoq, 0, 1, 1'b0,
                     "write decided in slot 2, scheduler off since reset");
        before_cycle(7);
        expect_write(round % 2, KindVoq, 0, 1, 1'b1,
                     "write decided in slot 3, scheduler off since reset");
        resume();
      end
      read_all();
    end
    random_traffic(20, 0);
    read_all();
  endtask

  task automatic finish_test();
    $display(
        "slots %0d, matches %0d (%0d in later iterations), answers %0d, writes taken %0d, refused %0d, cycles %0d",
        slots_checked, matches_checked, later_matches, answers_checked, writes_taken,
        writes_refused, cycles_run);
    if (slots_checked == 0 || answers_checked == 0) fail("nothing was compared");
    if (test_name.substr(0, 5) == "random" && fixed_iterations != 0 && later_matches == 0) begin
      fail("no match was made after the first iteration");
    end
    if (errors == 0) begin
      $display("PASS tb_dispatch_matcher test=%s", test_name);
    end else begin
      $display("FAIL tb_dispatch_matcher test=%s errors=%0d", test_name, errors);
    end
    $finish;
  endtask

  initial begin
    int slot_count;
    model = new(Modules, Ports, Links, Scheme);
    errors = 0;
    cycle = 0;
    slot = 0;
    rst = 1'b1;
    reset_hold = 4;
    reset_state();
    match.eligible = '0;
    match.link_enable = '1;
    match.iterations_minus_one = '0;
    match.grant_ok = '0;
    match.grant_voq = '0;
    control.ctrl = '0;
    control.ctrl.sched_enable = 1'b1;
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr = '0;
    regs.req_wdata = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("slots=%d", slot_count)) slot_count = 3000;
    if ($value$plusargs("iterations=%d", fixed_iterations)) fixed_iterations -= 1;
    else fixed_iterations = -1;

    case (test_name)
      "crrd_example": begin
        if (Modules != 3 || Ports != 3 || Links != 3 || MasterSlave) begin
          fail("the CRRD example needs N = M = K = 3 and a CRRD build");
        end else begin
          crrd_example(0, 1'b1);
          crrd_example(1, 1'b1);
          for (int round = 0; round < 4; round++) begin
            crrd_example(0, 1'b0);
            crrd_example(1, 1'b0);
            crrd_example(3, 1'b0);
          end
        end
      end
      "cmsd_example": begin
        if (Modules != 3 || Ports != 3 || Links != 3 || !MasterSlave) begin
          fail("the CMSD example needs N = M = K = 3 and the CMSD build");
        end else begin
          cmsd_example(0, 1'b1);
          cmsd_example(1, 1'b1);
          for (int round = 0; round < 4; round++) begin
            cmsd_example(0, 1'b0);
            cmsd_example(1, 1'b0);
            cmsd_example(3, 1'b0);
          end
        end
      end
      "random": begin
        apply_reset(3);
        random_traffic(slot_count, 500);
        read_all();
      end
      "pointer_access": begin
        if (Queues < 8) fail("the access test needs at least 8 VOQs");
        else pointer_access();
      end
      "reset_mid": reset_checks();
      "set_alternation": begin
        if (Links < 2 || (MasterSlave && Links > Modules) || Links >= Queues) begin
          fail("the set alternation test needs 2 to K links in CMSD and fewer links than VOQs");
        end else begin
          set_alternation(8);
        end
      end
      "random_init": begin
        apply_reset(2);
        requests.push_back('{1'b0, pointer_address(1, KindVoq, Queues - 1), 32'd0});
        requests.push_back('{1'b1, pointer_address(0, KindLink, 0), 32'd0});
        random_traffic(slot_count / 4, 200);
        read_all();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    steps(4);
    finish_test();
  end

endmodule
