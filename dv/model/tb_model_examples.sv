module tb_model_examples;
  import akm_pkg::*;
  import akm_model_pkg::*;

  localparam int Size = 3;

  akm_dispatch_model model;
  int slot_cycle;
  int checks;
  int failures;

  function automatic void expect_equal(string what, int expected, int seen);
    checks++;
    if (expected != seen) begin
      failures++;
      $error("example: %s expected %0d seen %0d", what, expected, seen);
    end
  endfunction

  function automatic void start(scheme_e scheme, int iterations);
    model = new(Size, Size, Size, scheme);
    model.configure(iterations, 1'b1);
    slot_cycle = 0;
  endfunction

  function automatic void run_cycles(int count);
    for (int cycle = 0; cycle < count; cycle++) begin
      model.tick(slot_cycle);
      slot_cycle = (slot_cycle + 1) % SlotCycles;
    end
  endfunction

  // run to the end of cycle 7 of the current slot
  function automatic void finish_slot();
    run_cycles(SlotCycles - slot_cycle);
  endfunction

  function automatic void admit_cells(int module_index, int queue, int count);
    for (int index = 0; index < count; index++) model.admit(module_index, queue);
  endfunction

  function automatic void expect_links(string what, int module_index, int expected[Size],
                                       bit phase1);
    for (int r = 0; r < Size; r++) begin
      expect_equal(
          $sformatf("%s IM %0d link %0d", what, module_index, r), expected[r],
          phase1 ? model.match_queue[module_index][r] : model.dispatch_queue[module_index][r]);
    end
  endfunction

  // figures 2 to 4: VOQ(i,0), VOQ(i,3), VOQ(i,4), VOQ(i,6) are not empty.
  // L(i,0) and L(i,1) grant VOQ(i,0), L(i,2) grants VOQ(i,3), VOQ(i,0) accepts
  // L(i,0), so P_L(i,0) = P_L(i,1) = 0, P_L(i,2) = 3 and P_V(i,0) = 0. Both sets
  // are preloaded alike. The cells arrive in slot 0, so the figure's matching
  // is matching 1 and moves set 1, and set 0 keeps the preload.
  task automatic crrd_example(int iterations, int cells);
    int phase1_links[Size];
    string label;
    label = $sformatf("CRRD %0d iterations %0d cells", iterations, cells);
    start(SchemeCrrd, iterations);
    model.preload_matcher(0, PointerKindLink, 2, 3);
    run_cycles(3);
    admit_cells(0, 0, cells);
    admit_cells(0, 3, cells);
    admit_cells(0, 4, cells);
    admit_cells(0, 6, cells);
    finish_slot();

    finish_slot();
    phase1_links = '{0, iterations > 1 ? 4 : Idle, 3};
    expect_equal($sformatf("%s set of matching 1", label), 1, model.phase1_set);
    expect_links($sformatf("%s phase 1", label), 0, phase1_links, 1'b1);

    // matching 2 runs on set 0, which holds the same preload, so it repeats the figure
    finish_slot();
    expect_links($sformatf("%s dispatch", label), 0, phase1_links, 1'b0);
    expect_equal($sformatf("%s P_L(0,0)", label), 1, model.link_pointer[1][0][0]);
    expect_equal($sformatf("%s P_L(0,2)", label), 4, model.link_pointer[1][0][2]);
    expect_equal($sformatf("%s P_V(0,0)", label), 1, model.queue_pointer[1][0][0]);
    expect_equal($sformatf("%s P_V(0,3)", label), 0, model.queue_pointer[1][0][3]);
    expect_equal($sformatf("%s P_C(0,0)", label), 1, model.central_pointer[1][0][0]);
    expect_equal($sformatf("%s P_C(2,0)", label), 1, model.central_pointer[1][2][0]);
    if (iterations > 1) begin
      expect_equal($sformatf("%s P_L(0,1)", label), 5, model.link_pointer[1][0][1]);
      expect_equal($sformatf("%s P_V(0,4)", label), 2, model.queue_pointer[1][0][4]);
    end else begin
      expect_equal($sformatf("%s P_L(0,1)", label), 0, model.link_pointer[1][0][1]);
    end
    expect_equal($sformatf("%s set 0 P_L(0,0)", label), 0, model.link_pointer[0][0][0]);
    expect_equal($sformatf("%s set 0 P_L(0,2)", label), 3, model.link_pointer[0][0][2]);
    expect_equal($sformatf("%s set 0 P_V(0,0)", label), 0, model.queue_pointer[0][0][0]);
    if (cells > 1) begin
      expect_links($sformatf("%s matching 2", label), 0, phase1_links, 1'b1);
    end

    // matching 3 is the second of set 1: with three cells per VOQ, VOQ(0,0) is still
    // in the sample and L(0,1) takes it, as the reference says of the next slot
    finish_slot();
    if (cells > 2) begin
      phase1_links = iterations > 1 ? '{3, 6, 4} : '{3, 0, 4};
      expect_links($sformatf("%s matching 3", label), 0, phase1_links, 1'b1);
    end
  endtask

  // figures 5 to 7: VOQ(i,0,0), VOQ(i,0,1) and VOQ(i,1,2) hold one cell each.
  // ML(i,0) and ML(i,1) take G(i,0), ML(i,2) takes G(i,1), SL(i,0,0) and
  // SL(i,0,1) take VOQ(i,0,0), and VOQ(i,0,0) accepts SL(i,0,0), so
  // P_ML(i,2) = 1, P_SL(i,1,2) = 2 and every other pointer is 0.
  task automatic cmsd_example(int iterations);
    int phase1_links[Size];
    start(SchemeCmsd, iterations);
    model.preload_matcher(0, PointerKindLink, 2, 1);
    model.preload_matcher(0, PointerKindSlave, 1 * SlaveStride + 2, 2);
    run_cycles(3);
    model.admit(0, 0 * Size + 0);
    model.admit(0, 1 * Size + 0);
    model.admit(0, 2 * Size + 1);
    finish_slot();

    finish_slot();
    phase1_links = '{0, iterations > 1 ? 3 : Idle, 7};
    expect_links($sformatf("CMSD %0d iterations phase 1", iterations), 0, phase1_links, 1'b1);

    finish_slot();
    expect_links($sformatf("CMSD %0d iterations dispatch", iterations), 0, phase1_links, 1'b0);
    expect_equal("CMSD P_ML(0,0)", 1, model.link_pointer[1][0][0]);
    expect_equal("CMSD P_SL(0,0,0)", 1, model.slave_pointer[1][0][0][0]);
    expect_equal("CMSD P_V(0,0)", 1, model.queue_pointer[1][0][0]);
    expect_equal("CMSD P_ML(0,2)", 2, model.link_pointer[1][0][2]);
    expect_equal("CMSD P_SL(0,1,2)", 0, model.slave_pointer[1][0][1][2]);
    expect_equal("CMSD P_V(0,7)", 0, model.queue_pointer[1][0][7]);
    if (iterations > 1) begin
      expect_equal("CMSD P_ML(0,1)", 1, model.link_pointer[1][0][1]);
      expect_equal("CMSD P_SL(0,0,1)", 2, model.slave_pointer[1][0][0][1]);
      expect_equal("CMSD P_V(0,3)", 2, model.queue_pointer[1][0][3]);
    end
    expect_equal("CMSD set 0 P_ML(0,2)", 1, model.link_pointer[0][0][2]);
    expect_equal("CMSD set 0 P_SL(0,1,2)", 2, model.slave_pointer[0][0][1][2]);
    expect_equal("CMSD set 0 P_V(0,0)", 0, model.queue_pointer[0][0][0]);
  endtask

  // figures 8 and 9: CM(0) receives requests of IM(0) for port 1, IM(1) for
  // port 2 and IM(2) for port 5. LC(0,0) grants IM(0) and LC(0,1) grants
  // IM(2), taken here as P_C(0,0) = 0 and P_C(0,1) = 2. LC(0,2) sends IM(1)
  // an open grant for OM(2), and IM(1) sends its cell of VOQ(1,8), which
  // arrived during the phase-1 slot of these requests.
  task automatic open_grant_example(int iterations);
    int requests[Size];
    int dispatch[Size];
    start(SchemeCrrdOg, iterations);
    model.preload_central(0, 1, 2);
    run_cycles(3);
    model.admit(0, 1 * Size + 0);
    model.admit(1, 2 * Size + 0);
    model.admit(2, 2 * Size + 1);
    finish_slot();

    run_cycles(3);
    model.admit(1, 2 * Size + 2);
    finish_slot();
    requests = '{3, Idle, Idle};
    expect_links("CRRD-OG phase 1", 0, requests, 1'b1);
    requests = '{6, Idle, Idle};
    expect_links("CRRD-OG phase 1", 1, requests, 1'b1);
    requests = '{7, Idle, Idle};
    expect_links("CRRD-OG phase 1", 2, requests, 1'b1);

    finish_slot();
    dispatch = '{3, Idle, Idle};
    expect_links("CRRD-OG dispatch", 0, dispatch, 1'b0);
    dispatch = '{8, Idle, Idle};
    expect_links("CRRD-OG dispatch", 1, dispatch, 1'b0);
    expect_equal("CRRD-OG open grant on LI(1,0)", 1, int'(model.dispatch_open[1][0]));
    dispatch = '{7, Idle, Idle};
    expect_links("CRRD-OG dispatch", 2, dispatch, 1'b0);
    expect_equal("CRRD-OG P_C(0,0)", 1, model.central_pointer[1][0][0]);
    expect_equal("CRRD-OG P_C(0,1)", 0, model.central_pointer[1][0][1]);
    expect_equal("CRRD-OG P_C(0,2)", 0, model.central_pointer[1][0][2]);
    expect_equal("CRRD-OG P_L(1,0)", 0, model.link_pointer[1][1][0]);
    expect_equal("CRRD-OG P_V(1,6)", 0, model.queue_pointer[1][1][6]);
    expect_equal("CRRD-OG P_V(1,8)", 0, model.queue_pointer[1][1][8]);
    expect_equal("CRRD-OG set 0 P_C(0,0)", 0, model.central_pointer[0][0][0]);
    expect_equal("CRRD-OG set 0 P_C(0,1)", 2, model.central_pointer[0][0][1]);

    // the concurrent match of VOQ(1,8) loses its only cell and is dropped
    expect_equal("CRRD-OG concurrent match of IM 1 link 0", 8, model.match_queue[1][0]);
    expect_equal("CRRD-OG concurrent match dropped", 1, int'(model.match_dropped[1][0]));

    finish_slot();
    dispatch = '{Idle, Idle, Idle};
    for (int i = 0; i < Size; i++) expect_links("CRRD-OG after the drop", i, dispatch, 1'b0);

    // the losing request returns, so VOQ(1,6) is matched again and sent
    finish_slot();
    dispatch = '{6, Idle, Idle};
    expect_links("CRRD-OG lost cell", 1, dispatch, 1'b0);
  endtask

  // two consecutive matchings on differently preloaded sets, one iteration.
  // IMs 0 and 1 hold two cells each in VOQ 0 (OM 0) and VOQ 1 (OM 1).
  task automatic set_alternation();
    int links[Size];
    start(SchemeCrrd, 1);
    for (int i = 0; i < 2; i++) begin
      model.preload_address(matcher_pointer_address(1, i, PointerKindLink, 1), 1);
      model.preload_address(matcher_pointer_address(0, i, PointerKindLink, 0), 1);
      model.preload_address(matcher_pointer_address(0, i, PointerKindLink, 2), 1);
      model.preload_address(matcher_pointer_address(0, i, PointerKindQueue, 1), 2);
    end
    model.preload_address(central_pointer_address(1, 1, 1), 1);
    model.preload_address(central_pointer_address(0, 1, 0), 1);
    run_cycles(3);
    for (int i = 0; i < 2; i++) begin
      admit_cells(i, 0, 2);
      admit_cells(i, 1, 2);
    end
    finish_slot();

    // matching 1 on set 1: L0 and L2 grant VOQ 0, L1 grants VOQ 1, VOQ 0 accepts L0
    finish_slot();
    links = '{0, 1, Idle};
    expect_links("alternation matching 1", 0, links, 1'b1);
    expect_links("alternation matching 1", 1, links, 1'b1);

    // matching 2 on set 0 holds the sample to these two matchings
    model.configure(1, 1'b0);

    // matching 2 on set 0: L0 and L2 grant VOQ 1, L1 grants VOQ 0, VOQ 1 accepts L2
    finish_slot();
    links = '{Idle, 0, 1};
    expect_links("alternation matching 2", 0, links, 1'b1);
    expect_links("alternation matching 2", 1, links, 1'b1);

    // phase 2 of matching 1 on set 1: LC(0,0) takes IM 0, LC(1,1) takes IM 1
    links = '{0, Idle, Idle};
    expect_links("alternation dispatch 1", 0, links, 1'b0);
    links = '{Idle, 1, Idle};
    expect_links("alternation dispatch 1", 1, links, 1'b0);
    expect_equal("alternation set 1 P_L(0,0)", 1, model.pointer_at(
                 matcher_pointer_address(1, 0, PointerKindLink, 0)));
    expect_equal("alternation set 1 P_V(0,0)", 1, model.pointer_at(
                 matcher_pointer_address(1, 0, PointerKindQueue, 0)));
    expect_equal("alternation set 1 P_L(1,1)", 2, model.pointer_at(
                 matcher_pointer_address(1, 1, PointerKindLink, 1)));
    expect_equal("alternation set 1 P_V(1,1)", 2, model.pointer_at(
                 matcher_pointer_address(1, 1, PointerKindQueue, 1)));
    expect_equal("alternation set 1 P_C(0,0)", 1, model.pointer_at(central_pointer_address(1, 0, 0)
                 ));
    expect_equal("alternation set 1 P_C(1,1)", 2, model.pointer_at(central_pointer_address(1, 1, 1)
                 ));
    expect_equal("alternation set 0 P_L(0,0) before matching 2 moves", 1, model.pointer_at(
                 matcher_pointer_address(0, 0, PointerKindLink, 0)));

    // phase 2 of matching 2 on set 0: LC(1,0) takes IM 1, LC(2,1) takes IM 0
    finish_slot();
    links = '{Idle, Idle, 1};
    expect_links("alternation dispatch 2", 0, links, 1'b0);
    links = '{Idle, 0, Idle};
    expect_links("alternation dispatch 2", 1, links, 1'b0);
    expect_equal("alternation set 0 P_L(0,2)", 2, model.pointer_at(
                 matcher_pointer_address(0, 0, PointerKindLink, 2)));
    expect_equal("alternation set 0 P_V(0,1)", 0, model.pointer_at(
                 matcher_pointer_address(0, 0, PointerKindQueue, 1)));
    expect_equal("alternation set 0 P_L(1,1)", 1, model.pointer_at(
                 matcher_pointer_address(0, 1, PointerKindLink, 1)));
    expect_equal("alternation set 0 P_V(1,0)", 2, model.pointer_at(
                 matcher_pointer_address(0, 1, PointerKindQueue, 0)));
    expect_equal("alternation set 0 P_C(1,0)", 2, model.pointer_at(central_pointer_address(0, 1, 0)
                 ));
    expect_equal("alternation set 0 P_C(2,1)", 1, model.pointer_at(central_pointer_address(0, 2, 1)
                 ));

    // neither matching moved the other set
    expect_equal("alternation set 1 P_L(0,2)", 0, model.pointer_at(
                 matcher_pointer_address(1, 0, PointerKindLink, 2)));
    expect_equal("alternation set 1 P_L(1,1) after matching 2", 2, model.pointer_at(
                 matcher_pointer_address(1, 1, PointerKindLink, 1)));
    expect_equal("alternation set 1 P_C(1,0)", 0, model.pointer_at(central_pointer_address(1, 1, 0)
                 ));
    expect_equal("alternation set 0 P_L(0,0)", 1, model.pointer_at(
                 matcher_pointer_address(0, 0, PointerKindLink, 0)));
    expect_equal("alternation set 0 P_C(0,0)", 0, model.pointer_at(central_pointer_address(0, 0, 0)
                 ));
    expect_equal("alternation set 0 P_C(1,1)", 0, model.pointer_at(central_pointer_address(0, 1, 1)
                 ));
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    crrd_example(4, 1);
    crrd_example(2, 1);
    crrd_example(1, 1);
    crrd_example(1, 3);
    crrd_example(4, 3);
    cmsd_example(4);
    cmsd_example(1);
    open_grant_example(4);
    open_grant_example(1);
    set_alternation();
    $display("examples: %0d checks, %0d failures", checks, failures);
    if (failures > 0 || checks == 0) $error("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
