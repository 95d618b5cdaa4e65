module akm_schedule_checker
  import akm_pkg::*;
  import akm_model_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 8,
    parameter int K = 8,
    parameter scheme_e Scheme = SchemeCrrd,
    parameter int PrintLimit = 20
) (
    input logic                                                  clk,
    input logic                                                  rst,
    input logic                                                  check_enable,
    input logic                                                  sched_enable,
    input logic        [IterationWidth-1:0]                      iterations_minus_one,
    input logic        [SlotCycleWidth-1:0]                      slot_cycle,
    input logic        [             K-1:0][N-1:0]               admit_valid,
    input logic        [             K-1:0][N-1:0][VoqWidth-1:0] admit_voq,
    input credit_msg_t [           K*N-1:0]                      credit_message,
    input logic        [             K-1:0][M-1:0]               read_request,
    input logic        [             K-1:0][M-1:0][VoqWidth-1:0] read_queue,
    input ctrl_t                                                 control = '0,
    input request_t    [             K-1:0][M-1:0]               request_message = '0,
    input grant_t      [             K-1:0][M-1:0]               grant_message = '0
);

  akm_dispatch_model model;

  int compared_slots;
  int matched_cells;
  int matched_idle;
  int mismatches;
  int admitted_cells;
  int stray_requests;

  initial begin
    model = new(N, M, K, Scheme);
    compared_slots = 0;
    matched_cells = 0;
    matched_idle = 0;
    mismatches = 0;
    admitted_cells = 0;
    stray_requests = 0;
  end

  // pointer preloads, into both sets unless one is named
  task automatic preload_matcher(input int module_index, input int kind, input int index,
                                 input int value, input int pointer_set = EverySet);
    model.preload_matcher(module_index, kind, index, value, pointer_set);
  endtask

  task automatic preload_central(input int central_index, input int output_module, input int value,
                                 input int pointer_set = EverySet);
    model.preload_central(central_index, output_module, value, pointer_set);
  endtask

  task automatic preload_address(input int address, input int value);
    model.preload_address(address, value);
  endtask

  function automatic void report_mismatch(int i, int r, int expected, int seen);
    mismatches++;
    if (mismatches <= PrintLimit) begin
      $error("schedule: slot %0d IM %0d link %0d expected %s seen %s", model.slot, i, r,
             expected == Idle ? "idle" : $sformatf("VOQ %0d", expected),
             seen == Idle ? "idle" : $sformatf("VOQ %0d", seen));
    end
  endfunction

  // compare the dispatch of this cycle, then advance the model by one cycle
  always @(posedge clk) begin
    if (rst) begin
      model.reset();
    end else begin
      int cycle;
      cycle = int'(slot_cycle);

      for (int i = 0; i < K; i++) begin
        for (int r = 0; r < M; r++) begin
          if (r == cycle) begin
            int expected;
            int seen;
            expected = model.dispatch_queue[i][r];
            seen = read_request[i][r] ? int'(read_queue[i][r]) : Idle;
            if (check_enable) begin
              compared_slots++;
              if (expected != seen) report_mismatch(i, r, expected, seen);
              else if (seen == Idle) matched_idle++;
              else matched_cells++;
            end
          end else if (read_request[i][r] && check_enable) begin
            stray_requests++;
            if (stray_requests <= PrintLimit) begin
              $error("schedule: slot %0d IM %0d link %0d read request in slot cycle %0d",
                     model.slot, i, r, cycle);
            end
          end
        end
      end

      for (int i = 0; i < K; i++) begin
        for (int h = 0; h < N; h++) begin
          if (admit_valid[i][h]) begin
            model.admit(i, int'(admit_voq[i][h]));
            admitted_cells++;
          end
        end
      end

      // requests and grants that arrive with bad parity
      for (int i = 0; i < K; i++) begin
        for (int r = 0; r < M; r++) begin
          request_t request;
          grant_t   grant;
          bit       request_bad;
          bit       grant_bad;
          request = request_message[i][r];
          grant = grant_message[i][r];
          request_bad = request.parity !== request_parity(request) ||
              (request.valid === 1'b1 && int'(request.module_index) >= K);
          grant_bad = grant.parity !== grant_parity(grant);
          if (cycle == RequestCycle && request_bad) model.corrupt_request(i, r);
          if (cycle == GrantCycle && grant_bad) model.corrupt_grant(i, r);
        end
      end

      // every IM drops a message with bad parity
      for (int p = 0; p < K * N; p++) begin
        credit_msg_t message;
        message = credit_message[p];
        if (message.valid === 1'b1 && message.parity == credit_parity(message)) begin
          model.credit_message(p, int'(message.source), message.reply, int'(message.epoch),
                               int'(message.count));
        end
      end

      model.control(control.mask_update === 1'b1, link_mask_t'(control.mask_value),
                    control.resync_update === 1'b1, control.resync_scope,
                    int'(control.resync_index));
      model.configure(int'(iterations_minus_one) + 1, sched_enable);
      model.tick(cycle);
    end
  end

  function automatic void report();
    $display(
        "schedule: %0d link slots compared, %0d cells and %0d idle matched, %0d mismatches, %0d stray read requests, %0d cells admitted",
        compared_slots, matched_cells, matched_idle, mismatches, stray_requests, admitted_cells);
    $display(
        "schedule: model %0d regular grants, %0d lost requests, %0d open grants (%0d taken), %0d dropped matches, %0d replies taken, %0d credit messages ignored",
        model.regular_grants, model.lost_requests, model.open_grants, model.open_grants_taken,
        model.dropped_matches, model.replies_taken, model.ignored_credits);
  endfunction

  final begin
    report();
    if (mismatches > 0) $error("schedule: %0d mismatches", mismatches);
    if (stray_requests > 0) $error("schedule: %0d stray read requests", stray_requests);
    if (admitted_cells > 0 && matched_cells == 0) begin
      $error("schedule: %0d cells admitted but no dispatch was compared", admitted_cells);
    end
  end

endmodule
