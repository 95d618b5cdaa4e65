module akm_apb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int ReadyTimeout = 2000;

  int errors = 0;
  int accesses = 0;
  int last_wait_states = 0;

  // strobes and protection of the next transfers, which the fabric must ignore
  logic [3:0] write_strobe = 4'hF;
  logic [2:0] protection = 3'b000;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  int transfers_started = 0;

  // With +drive_falling the bus changes at the falling edge and pready is read at the rising
  // edge that ends each cycle.
  bit drive_falling;

  initial drive_falling = $test$plusargs("drive_falling");

  task automatic drive_edge();
    if (drive_falling) @(negedge clk);
    else @(posedge clk);
  endtask

  task automatic sample_edge();
    if (drive_falling) @(posedge clk);
    else @(negedge clk);
  endtask

  // one transfer, started right after a rising edge, or at the next falling edge with
  // +drive_falling
  task automatic transfer(input logic write, input logic [15:0] address,
                          input logic [31:0] write_data, output logic [31:0] read_data,
                          output logic error);
    int   waits;
    int   serial;
    logic ready;
    if (drive_falling && clk !== 1'b0) @(negedge clk);
    transfers_started++;
    serial = transfers_started;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? write_data : '0;
    pstrb   <= write ? write_strobe : 4'h0;
    pprot   <= protection;
    drive_edge();
    penable <= 1'b1;
    waits = 0;
    forever begin
      sample_edge();
      ready = pready;
      read_data = prdata;
      error = pslverr;
      drive_edge();
      if (ready) break;
      waits++;
      if (waits > ReadyTimeout) begin
        $error("apb: no pready %0d cycles after access to 0x%03h", ReadyTimeout, address);
        errors++;
        break;
      end
    end
    last_wait_states = waits;
    accesses++;

    // The bus goes idle only when no next transfer starts in the same time step. Verilator
    // 5.052 can apply the two nonblocking assignments to psel of back-to-back transfers out of
    // order, which left psel low under the next transfer.
    fork
      begin
        #0;
        if (transfers_started == serial) begin
          psel    <= 1'b0;
          penable <= 1'b0;
          pwrite  <= 1'b0;
        end
      end
    join_none
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] data,
                       input bit expect_error = 0);
    logic [31:0] unused;
    logic error;
    transfer(1'b1, address, data, unused, error);
    if (error !== logic'(expect_error)) begin
      $error("apb: write 0x%03h pslverr %b, expected %b", address, error, expect_error);
      errors++;
    end
  endtask

  task automatic read(input logic [15:0] address, output logic [31:0] data,
                      input bit expect_error = 0);
    logic error;
    transfer(1'b0, address, '0, data, error);
    if (error !== logic'(expect_error)) begin
      $error("apb: read 0x%03h pslverr %b, expected %b", address, error, expect_error);
      errors++;
    end
    if (!expect_error && $isunknown(data)) begin
      $error("apb: read 0x%03h returned unknown data %h", address, data);
      errors++;
    end
  endtask

  task automatic check(input logic [15:0] address, input logic [31:0] expected, input string what);
    logic [31:0] data;
    read(address, data);
    if (data !== expected) begin
      $error("apb: %s at 0x%03h read 0x%08h, expected 0x%08h", what, address, data, expected);
      errors++;
    end
  endtask

endmodule
