module tb_model_faults;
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
      $error("faults: %s expected %0d seen %0d", what, expected, seen);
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

  function automatic void broadcast_mask(link_mask_t value);
    model.control(1'b1, value, 1'b0, ResyncPort, 0);
  endfunction

  function automatic void broadcast_resync(resync_scope_e scope, int index);
    model.control(1'b0, '0, 1'b1, scope, index);
  endfunction

  function automatic int port_queue(int port);
    return (port % Size) * Size + port / Size;
  endfunction

  // link r of IM 0 used by phase 1 (matches) or by the data slot (dispatch)
  function automatic void expect_link_use(string what, int r, bit used, bit phase1);
    int queue;
    queue = phase1 ? model.match_queue[0][r] : model.dispatch_queue[0][r];
    expect_equal($sformatf("%s link %0d in use", what, r), used, queue != Idle);
  endfunction

  // CM 1 masked by a broadcast in slot 4 (boundary S = 6) and unmasked by one in
  // slot 9 (S = 11). IM 0 alone holds 8 cells in every VOQ, so with 4 iterations
  // phase 1 matches every enabled link and every request is granted.
  task automatic mask_test();
    longint lost_before;
    start(SchemeCrrd, 4);
    run_cycles(3);
    for (int v = 0; v < Size * Size; v++) admit_cells(0, v, 8);
    finish_slot();
    for (int slot = 1; slot < 4; slot++) finish_slot();

    // slot 4: the later of two changes in one slot is used
    run_cycles(2);
    broadcast_mask(3'b100);
    run_cycles(1);
    broadcast_mask(3'b010);
    finish_slot();
    expect_link_use("mask slot 4 phase 1", 1, 1'b1, 1'b1);

    // slot 5 = S-1: link 1 still matched, and its grant of slot 5 moves a cell in data slot 6
    finish_slot();
    expect_link_use("mask slot 5 phase 1", 1, 1'b1, 1'b1);
    expect_link_use("mask data slot 6", 1, 1'b1, 1'b0);
    expect_link_use("mask data slot 6", 2, 1'b1, 1'b0);
    lost_before = model.lost_requests;

    // slot 6 = S: link 1 leaves phase 1, CM 1 grants nothing, so the request on it is lost
    finish_slot();
    expect_link_use("mask slot 6 phase 1", 1, 1'b0, 1'b1);
    expect_link_use("mask slot 6 phase 1", 0, 1'b1, 1'b1);
    expect_link_use("mask slot 6 phase 1", 2, 1'b1, 1'b1);
    expect_link_use("mask data slot 7", 1, 1'b0, 1'b0);
    expect_equal("mask requests lost on CM 1", 1, int'(model.lost_requests - lost_before));

    for (int slot = 7; slot < 9; slot++) begin
      finish_slot();
      expect_link_use($sformatf("mask slot %0d phase 1", slot), 1, 1'b0, 1'b1);
      expect_link_use($sformatf("mask data slot %0d", slot + 1), 1, 1'b0, 1'b0);
    end

    // slot 9: unmask, effective from slot 11
    run_cycles(5);
    broadcast_mask(3'b000);
    finish_slot();
    expect_link_use("unmask slot 9 phase 1", 1, 1'b0, 1'b1);
    expect_link_use("unmask data slot 10", 1, 1'b0, 1'b0);
    finish_slot();
    expect_link_use("unmask slot 10 phase 1", 1, 1'b0, 1'b1);
    expect_link_use("unmask data slot 11", 1, 1'b0, 1'b0);
    finish_slot();
    expect_link_use("unmask slot 11 phase 1", 1, 1'b1, 1'b1);
    expect_link_use("unmask data slot 12", 1, 1'b0, 1'b0);
    finish_slot();
    expect_link_use("unmask data slot 13", 1, 1'b1, 1'b0);
  endtask

  // port 1 (VOQ 3 of every IM) resynchronized by a broadcast in slot 1, so the
  // freeze starts at S = 3 and the edge that ends slot 2 leaves VOQ 3 out of the sample
  task automatic resync_test();
    int queue;
    int credits_before;
    start(SchemeCrrd, 1);
    queue = port_queue(1);
    run_cycles(3);
    admit_cells(0, queue, 3);
    finish_slot();

    run_cycles(3);
    broadcast_resync(ResyncPort, 1);
    finish_slot();
    expect_equal("resync slot 1 IM 0 link 0", queue, model.match_queue[0][0]);
    expect_equal("resync epoch before S", 0, model.epoch[1]);

    finish_slot();
    expect_equal("resync slot 2 IM 0 link 0", queue, model.match_queue[0][0]);
    expect_equal("resync frozen at the end of slot 2", 1, model.frozen[0][queue]);
    expect_equal("resync IM 2 frozen", 1, model.frozen[2][queue]);
    expect_equal("resync sample of slot 2", 0, model.eligible[0][queue]);
    expect_equal("resync epoch at S", 1, model.epoch[1]);
    expect_equal("resync other port not frozen", 0, model.frozen[0][port_queue(2)]);

    // matching 2 still goes through phase 2 in slot 3, and nothing is matched while frozen
    finish_slot();
    expect_equal("resync slot 3 IM 0 link 0", Idle, model.match_queue[0][0]);
    expect_equal("resync data slot 4 IM 0 link 0", queue, model.dispatch_queue[0][0]);
    credits_before = model.credits[0][queue];
    expect_equal("resync credits after two matches", 6, credits_before);

    // a credit while frozen and a reply of the old epoch are ignored
    run_cycles(2);
    model.credit_message(1, 0, 1'b0, 1, 1);
    finish_slot();
    expect_equal("resync credit while frozen", credits_before, model.credits[0][queue]);
    run_cycles(2);
    model.credit_message(1, 0, 1'b1, 0, 2);
    finish_slot();
    expect_equal("resync reply of the old epoch", 1, model.frozen[0][queue]);

    // a reply of the current epoch in cycle 6 takes effect at the end of cycle 7,
    // too late for the sample taken at that edge
    run_cycles(6);
    model.credit_message(1, 0, 1'b1, 1, 2);
    finish_slot();
    expect_equal("resync credits from the reply", InitialCredits - 2, model.credits[0][queue]);
    expect_equal("resync unfrozen by the reply", 0, model.frozen[0][queue]);
    expect_equal("resync sample after the reply edge", 0, model.eligible[0][queue]);
    expect_equal("resync IM 1 still frozen", 1, model.frozen[1][queue]);
    finish_slot();
    expect_equal("resync sample one slot later", 1, model.eligible[0][queue]);

    // credits of the old epoch are ignored after the unfreeze, those of the new one count
    run_cycles(1);
    model.credit_message(1, 0, 1'b0, 0, 1);
    run_cycles(2);
    expect_equal("resync old epoch credit", InitialCredits - 2, model.credits[0][queue]);
    model.credit_message(1, 0, 1'b0, 1, 1);
    run_cycles(2);
    expect_equal("resync new epoch credit", InitialCredits - 1, model.credits[0][queue]);
    finish_slot();

    // a reply in the cycle that ends with a new freeze of its port is not taken
    run_cycles(4);
    broadcast_resync(ResyncAll, 0);
    finish_slot();
    run_cycles(7);
    credits_before = model.credits[1][queue];
    model.credit_message(1, 1, 1'b1, 1, 3);
    finish_slot();
    run_cycles(1);
    expect_equal("resync reply at a freeze edge", 1, model.frozen[1][queue]);
    expect_equal("resync reply at a freeze edge credits", credits_before, model.credits[1][queue]);
    expect_equal("resync epoch after the second resync", 2, model.epoch[1]);
    expect_equal("resync every port frozen", 1, model.frozen[2][port_queue(8)]);
    finish_slot();
  endtask

  // CRRD-OG: IM 1 loses LC(0,0) to IM 0 and gets an open grant for OM 1, which
  // VOQ(1,1,0) (port 3) would take unless it is frozen in cycle 0 of that slot
  task automatic open_grant_frozen_test(bit freeze);
    string label;
    label = freeze ? "frozen open grant" : "open grant";
    start(SchemeCrrdOg, 1);
    run_cycles(3);
    model.admit(0, 0);
    model.admit(1, 0);
    model.admit(1, 1);
    if (freeze) broadcast_resync(ResyncPort, 3);
    finish_slot();

    finish_slot();
    expect_equal($sformatf("%s matching 1 IM 1 link 0", label), 0, model.match_queue[1][0]);
    expect_equal($sformatf("%s frozen from slot 2", label), freeze, model.frozen[1][1]);

    finish_slot();
    expect_equal($sformatf("%s IM 0 link 0", label), 0, model.dispatch_queue[0][0]);
    expect_equal($sformatf("%s open grants", label), 1, model.open_grants);
    expect_equal($sformatf("%s IM 1 link 0", label), freeze ? Idle : 1, model.dispatch_queue[1][0]);
    expect_equal($sformatf("%s taken", label), freeze ? 0 : 1, model.open_grants_taken);
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    mask_test();
    resync_test();
    open_grant_frozen_test(1'b0);
    open_grant_frozen_test(1'b1);
    $display("faults: %0d checks, %0d failures", checks, failures);
    if (failures > 0 || checks == 0) $error("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
