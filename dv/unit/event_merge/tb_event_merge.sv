module tb_event_merge
  import akm_pkg::*;
#(
    parameter int Sources = 4
);

  localparam int Cycles = 64;
  localparam int SourceWidth = (Sources > 1) ? $clog2(Sources) : 1;

  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  akm_event_if sources[Sources] ();
  akm_event_if merged ();

  akm_event_merge #(
      .Sources(Sources)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .sources(sources),
      .merged (merged)
  );

  logic [Sources-1:0] arrive;
  int sequence_number;

  for (genvar source = 0; source < Sources; source++) begin : g_source
    assign sources[source].valid   = arrive[source];
    assign sources[source].dropped = '0;
    assign sources[source].charge  = '0;
    always_comb begin
      sources[source].event_info = '0;
      sources[source].event_info.code = EvWatchdog;
      sources[source].event_info.location = EventLocationWidth'(source);
      sources[source].event_info.slot = SlotWidth'(sequence_number);
    end
  end

  int errors;
  int served;
  int last_source;
  int served_count[Sources];

  function automatic void fail(string message);
    errors++;
    $error("tb: %s", message);
  endfunction

  // every source always holds an event, so the round robin must serve them in turn
  always @(posedge clk) begin
    if (!rst && merged.valid) begin
      int source;
      source = int'(merged.event_info.location);
      if (source >= Sources) begin
        fail($sformatf("event from source %0d of %0d", source, Sources));
      end else begin
        if (last_source >= 0 && source != (last_source + 1) % Sources) begin
          fail($sformatf("source %0d served after source %0d", source, last_source));
        end
        served_count[source]++;
      end
      last_source = source;
      served++;
    end
  end

  initial begin
    errors = 0;
    served = 0;
    last_source = -1;
    served_count = '{default: 0};
    arrive = '0;
    sequence_number = 0;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    arrive = '1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      sequence_number++;
    end
    arrive = '0;
    repeat (2 * Sources) @(negedge clk);
    $display("tb: %0d events served from %0d sources", served, Sources);
    for (int source = 0; source < Sources; source++) begin
      if (served_count[source] < Cycles / Sources - 1) begin
        fail($sformatf(
             "source %0d served %0d times in %0d cycles", source, served_count[source], Cycles));
      end
    end
    if (errors == 0) $display("TEST PASSED: event_merge Sources=%0d", Sources);
    else $display("TEST FAILED: event_merge Sources=%0d, %0d errors", Sources, errors);
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "tb: watchdog expired");
  end

endmodule
