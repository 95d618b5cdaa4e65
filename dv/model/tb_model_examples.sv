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

  function automatic void expect_links(string what, int module_index, int expected[Size],
                                       bit phase1);
    for (int r = 0; r < Size; r++) begin
      expect_equal(
          $sformatf("%s IM %0d link %0d", what, module_index, r), expected[r],
          phase1 ? model.match_queue[module_index][r] : model.dispatch_queue[module_index][r]);
    end
  endfunction

  // figures 2 to 4: VOQ(i,0), VOQ(i,3), VOQ(i,4), VOQ(i,6) hold one cell each.
  // L(i,0) and L(i,1) grant VOQ(i,0), L(i,2) grants VOQ(i,3), VOQ(i,0) accepts
  // L(i,0), so P_L(i,0) = P_L(i,1) = 0, P_L(i,2) = 3 and P_V(i,0) = 0.
  task automatic crrd_example(int iterations);
    int phase1_links[Size];
    start(SchemeCrrd, iterations);
    model.preload_matcher(0, PointerKindLink, 2, 3);
    run_cycles(3);
    model.admit(0, 0);
    model.admit(0, 3);
    model.admit(0, 4);
    model.admit(0, 6);
    finish_slot();

    finish_slot();
    phase1_links = '{0, iterations > 1 ? 4 : Idle, 3};
    expect_links($sformatf("CRRD %0d iterations phase 1", iterations), 0, phase1_links, 1'b1);

    finish_slot();
    expect_links($sformatf("CRRD %0d iterations dispatch", iterations), 0, phase1_links, 1'b0);
    expect_equal("CRRD P_L(0,0)", 1, model.link_pointer[0][0]);
    expect_equal("CRRD P_L(0,2)", 4, model.link_pointer[0][2]);
    expect_equal("CRRD P_V(0,0)", 1, model.queue_pointer[0][0]);
    expect_equal("CRRD P_V(0,3)", 0, model.queue_pointer[0][3]);
    expect_equal("CRRD P_C(0,0)", 1, model.central_pointer[0][0]);
    expect_equal("CRRD P_C(2,0)", 1, model.central_pointer[2][0]);
    if (iterations > 1) begin
      expect_equal("CRRD P_L(0,1)", 5, model.link_pointer[0][1]);
      expect_equal("CRRD P_V(0,4)", 2, model.queue_pointer[0][4]);
    end else begin
      expect_equal("CRRD P_L(0,1)", 0, model.link_pointer[0][1]);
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
    model.preload_matcher(0, PointerKindSlave, 1 * 8 + 2, 2);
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
    expect_equal("CMSD P_ML(0,0)", 1, model.link_pointer[0][0]);
    expect_equal("CMSD P_SL(0,0,0)", 1, model.slave_pointer[0][0][0]);
    expect_equal("CMSD P_V(0,0)", 1, model.queue_pointer[0][0]);
    expect_equal("CMSD P_ML(0,2)", 2, model.link_pointer[0][2]);
    expect_equal("CMSD P_SL(0,1,2)", 0, model.slave_pointer[0][1][2]);
    expect_equal("CMSD P_V(0,7)", 0, model.queue_pointer[0][7]);
    if (iterations > 1) begin
      expect_equal("CMSD P_ML(0,1)", 1, model.link_pointer[0][1]);
      expect_equal("CMSD P_SL(0,0,1)", 2, model.slave_pointer[0][0][1]);
      expect_equal("CMSD P_V(0,3)", 2, model.queue_pointer[0][3]);
    end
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
    expect_equal("CRRD-OG P_C(0,0)", 1, model.central_pointer[0][0]);
    expect_equal("CRRD-OG P_C(0,1)", 0, model.central_pointer[0][1]);
    expect_equal("CRRD-OG P_C(0,2)", 0, model.central_pointer[0][2]);
    expect_equal("CRRD-OG P_L(1,0)", 0, model.link_pointer[1][0]);
    expect_equal("CRRD-OG P_V(1,6)", 0, model.queue_pointer[1][6]);
    expect_equal("CRRD-OG P_V(1,8)", 0, model.queue_pointer[1][8]);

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

  initial begin
    checks   = 0;
    failures = 0;
    crrd_example(4);
    crrd_example(2);
    crrd_example(1);
    cmsd_example(4);
    cmsd_example(1);
    open_grant_example(4);
    open_grant_example(1);
    $display("examples: %0d checks, %0d failures", checks, failures);
    if (failures > 0 || checks == 0) $error("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
