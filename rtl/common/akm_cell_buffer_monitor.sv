module akm_cell_buffer_monitor
  import akm_pkg::*;
#(
    parameter int Readers = 8,
    parameter int Capacity = 512,
    parameter int CellWidth = 9,
    parameter int QueueWidth = 6,
    parameter int FreeWidth = 9,
    parameter int QueuedWidth = 10,
    parameter logic [3:0] IndSpace = 4'h3,
    localparam int SbeWidth = $clog2(EccWords + 1)
) (
    input logic clk,
    input logic rst,

    input logic [EventLocationWidth-1:0] location,
    input logic [       ModuleWidth-1:0] instance_index,

    input logic [SlotWidth-1:0] slot_number,

    // list and free list faults, in the cycle they happen
    input logic                  double_alloc,
    input logic [ CellWidth-1:0] alloc_cell,
    input logic                  double_free,
    input logic [ CellWidth-1:0] free_cell,
    input logic                  empty_read,
    input logic [QueueWidth-1:0] empty_queue,

    // ecc results, registered with the beat on the read port
    input logic [ SbeWidth-1:0] sbe_count[Readers],
    input logic [  Readers-1:0] dbe_cell,
    input logic [CellWidth-1:0] ecc_cell [Readers],

    // cell accounting
    input logic [  FreeWidth-1:0] free_count  [2],
    input logic [QueuedWidth-1:0] queued_count,
    input logic [    Readers-1:0] reading,

    // indirect register access
    input  logic                    req_valid,
    input  logic                    req_write,
    input  logic [IndAddrWidth-1:0] req_addr,
    output logic                    rsp_valid,
    output logic [IndDataWidth-1:0] rsp_rdata,
    output logic                    rsp_error,

    output logic                      event_valid,
    output event_t                    event_info,
    output logic   [DroppedWidth-1:0] event_dropped
);

  localparam int SumWidth = $clog2(2 * Capacity + 2 * Readers + 1);
  localparam int ReaderCountWidth = $clog2(Readers + 1);
  localparam int SbeSumWidth = $clog2(EccWords * Readers + 1);
  localparam int RaisedWidth = $clog2(2 * Readers + 5);

  typedef enum logic [3:0] {
    ItemSbe  = 4'd0,
    ItemDbe  = 4'd1,
    ItemLeak = 4'd2
  } item_e;

  // registered faults
  logic                  double_alloc_q;
  logic [ CellWidth-1:0] alloc_cell_q;
  logic                  double_free_q;
  logic [ CellWidth-1:0] free_cell_q;
  logic                  empty_read_q;
  logic [QueueWidth-1:0] empty_queue_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      double_alloc_q <= 1'b0;
      alloc_cell_q   <= '0;
      double_free_q  <= 1'b0;
      free_cell_q    <= '0;
      empty_read_q   <= 1'b0;
      empty_queue_q  <= '0;
    end else begin
      double_alloc_q <= double_alloc;
      alloc_cell_q   <= alloc_cell;
      double_free_q  <= double_free;
      free_cell_q    <= free_cell;
      empty_read_q   <= empty_read;
      empty_queue_q  <= empty_queue;
    end
  end

  // conservation, two stages from the counts
  logic [ReaderCountWidth-1:0] reading_count;
  logic [        SumWidth-1:0] free_sum_q;
  logic [        SumWidth-1:0] used_sum_q;
  logic [        SumWidth-1:0] total_q;
  logic                        mismatch_q;
  logic                        mismatch_seen_q;
  logic                        conservation_onset;

  always_comb begin
    reading_count = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      reading_count += ReaderCountWidth'(reading[reader]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      free_sum_q      <= SumWidth'(Capacity);
      used_sum_q      <= '0;
      total_q         <= SumWidth'(Capacity);
      mismatch_q      <= 1'b0;
      mismatch_seen_q <= 1'b0;
    end else begin
      free_sum_q      <= SumWidth'(free_count[0]) + SumWidth'(free_count[1]);
      used_sum_q      <= SumWidth'(queued_count) + SumWidth'(reading_count);
      total_q         <= free_sum_q + used_sum_q;
      mismatch_q      <= (free_sum_q + used_sum_q) != SumWidth'(Capacity);
      mismatch_seen_q <= mismatch_q;
    end
  end

  assign conservation_onset = mismatch_q && !mismatch_seen_q;

  // event choice, first by kind, then lowest reader
  logic   ecc_valid;
  event_t ecc_event;
  event_t next_event;
  logic   next_valid;

  always_comb begin
    ecc_valid = 1'b0;
    ecc_event = '{code: EvNone, location: location, detail: '0, slot: slot_number};
    for (int reader = Readers - 1; reader >= 0; reader--) begin
      if (sbe_count[reader] != '0) begin
        ecc_valid = 1'b1;
        ecc_event = '{
            code: EvBufferSbe,
            location: location,
            detail: EventDetailWidth'(ecc_cell[reader]),
            slot: slot_number
        };
      end
    end
    for (int reader = Readers - 1; reader >= 0; reader--) begin
      if (dbe_cell[reader]) begin
        ecc_valid = 1'b1;
        ecc_event = '{
            code: EvBufferDbe,
            location: location,
            detail: EventDetailWidth'(ecc_cell[reader]),
            slot: slot_number
        };
      end
    end
  end

  always_comb begin
    next_valid = 1'b1;
    if (double_alloc_q) begin
      next_event = '{
          code: EvBufferDoubleAlloc,
          location: location,
          detail: EventDetailWidth'(alloc_cell_q),
          slot: slot_number
      };
    end else if (double_free_q) begin
      next_event = '{
          code: EvBufferDoubleFree,
          location: location,
          detail: EventDetailWidth'(free_cell_q),
          slot: slot_number
      };
    end else if (conservation_onset) begin
      next_event = '{
          code: EvBufferConservation,
          location: location,
          detail: EventDetailWidth'(total_q),
          slot: slot_number
      };
    end else if (empty_read_q) begin
      next_event = '{
          code: EvBufferEmptyRead,
          location: location,
          detail: EventDetailWidth'(empty_queue_q),
          slot: slot_number
      };
    end else begin
      next_valid = ecc_valid;
      next_event = ecc_event;
    end
  end

  // events raised this cycle, one per fault and one per reader and ecc kind
  logic [RaisedWidth-1:0] raised_count;

  always_comb begin
    raised_count = RaisedWidth'(double_alloc_q) + RaisedWidth'(double_free_q)
        + RaisedWidth'(conservation_onset) + RaisedWidth'(empty_read_q);
    for (int reader = 0; reader < Readers; reader++) begin
      raised_count += RaisedWidth'(sbe_count[reader] != '0) + RaisedWidth'(dbe_cell[reader]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      event_valid   <= 1'b0;
      event_info    <= '{code: EvNone, location: '0, detail: '0, slot: '0};
      event_dropped <= '0;
    end else begin
      event_valid <= next_valid;
      event_info <= next_valid ? next_event : '{
          code: EvNone,
          location: '0,
          detail: '0,
          slot: '0
      };
      event_dropped <= next_valid ? DroppedWidth'(raised_count - 1'b1) : '0;
    end
  end

  // counters
  logic [SbeSumWidth-1:0] sbe_sum_q;
  logic [ReaderCountWidth-1:0] dbe_sum_q;
  logic [IndDataWidth-1:0] sbe_counter;
  logic [IndDataWidth-1:0] dbe_counter;
  logic [IndDataWidth-1:0] leak_counter;
  logic [SbeSumWidth-1:0] sbe_sum;
  logic [ReaderCountWidth-1:0] dbe_sum;

  always_comb begin
    sbe_sum = '0;
    dbe_sum = '0;
    for (int reader = 0; reader < Readers; reader++) begin
      sbe_sum += SbeSumWidth'(sbe_count[reader]);
      dbe_sum += ReaderCountWidth'(dbe_cell[reader]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sbe_sum_q    <= '0;
      dbe_sum_q    <= '0;
      sbe_counter  <= '0;
      dbe_counter  <= '0;
      leak_counter <= '0;
    end else begin
      sbe_sum_q <= sbe_sum;
      dbe_sum_q <= dbe_sum;
      sbe_counter <= sbe_counter + IndDataWidth'(sbe_sum_q);
      dbe_counter <= dbe_counter + IndDataWidth'(dbe_sum_q);
      leak_counter <= leak_counter + IndDataWidth'(double_alloc_q) + IndDataWidth'(double_free_q)
          + IndDataWidth'(conservation_onset);
    end
  end

  // indirect reads, answered two cycles after the request
  logic request_hit;
  logic hit_q;
  logic write_q;
  logic [3:0] item_q;
  logic item_known_q;

  assign request_hit = req_valid && (req_addr[15:12] == IndSpace)
      && (req_addr[11:8] == 4'(instance_index));

  always_ff @(posedge clk) begin
    if (rst) begin
      hit_q        <= 1'b0;
      write_q      <= 1'b0;
      item_q       <= '0;
      item_known_q <= 1'b0;
    end else begin
      hit_q        <= request_hit;
      write_q      <= req_write;
      item_q       <= req_addr[3:0];
      item_known_q <= (req_addr[7:4] == '0) && (req_addr[3:0] <= ItemLeak);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_valid <= 1'b0;
      rsp_rdata <= '0;
      rsp_error <= 1'b0;
    end else begin
      rsp_valid <= hit_q;
      rsp_error <= hit_q && (write_q || !item_known_q);
      rsp_rdata <= '0;
      if (hit_q && !write_q && item_known_q) begin
        case (item_q)
          ItemSbe: rsp_rdata <= sbe_counter;
          ItemDbe: rsp_rdata <= dbe_counter;
          default: rsp_rdata <= leak_counter;
        endcase
      end
    end
  end

endmodule
