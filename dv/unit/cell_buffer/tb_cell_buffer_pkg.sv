package tb_cell_buffer_pkg;
  import akm_pkg::*;

  localparam int MaxQueues = 64;
  localparam int MaxTagWidth = 8;

  typedef logic [CellBeats-1:0][BankWordWidth-1:0] flips_t;

  typedef struct packed {
    logic [CellBeats-1:0][BeatWidth-1:0] data;
    flips_t                              flips;
    logic [CellBeats-1:0]                bad_beats;
    logic [MaxTagWidth-1:0]              tag;
    logic                                lane;
    logic [15:0]                         queue;
    logic [15:0]                         writer;
    logic [31:0]                         start;
    logic [31:0]                         serial;
  } cell_t;

  // word bit of a data bit, code word k holds data 64k+i at word bit 72k+i
  function automatic int data_column(int data_bit);
    return (data_bit / EccDataWidth) * (EccDataWidth + EccCheckWidth) + data_bit % EccDataWidth;
  endfunction

  // flipped bits of one code word
  function automatic int word_flips(logic [BankWordWidth-1:0] flips, int word);
    int count = 0;
    for (int i = 0; i < EccDataWidth + EccCheckWidth; i++) begin
      count += int'(flips[word*(EccDataWidth+EccCheckWidth)+i]);
    end
    return count;
  endfunction

  // data bits as read from a flipped word
  function automatic logic [BeatWidth-1:0] flipped_data(logic [BeatWidth-1:0] data,
                                                        logic [BankWordWidth-1:0] flips);
    for (int d = 0; d < BeatWidth; d++) data[d] ^= flips[data_column(d)];
    return data;
  endfunction

  // reference queue model: queue order, lanes, free rows and reservations
  class cell_buffer_model;
    int     queues;
    int     capacity;
    bit     output_mode;
    cell_t  cells[int];
    int     fifo        [MaxQueues] [$];
    int     free_rows   [    Lanes];
    int     reserved;
    int     stored;
    int     next_serial;
    longint sbe_words;
    longint dbe_cells;
    longint dbe_words;
    string  last_error;

    function new(int queues, int capacity, bit output_mode);
      this.queues = queues;
      this.capacity = capacity;
      this.output_mode = output_mode;
      next_serial = 0;
      reset();
    endfunction

    function void reset();
      cells.delete();
      for (int q = 0; q < MaxQueues; q++) fifo[q].delete();
      for (int l = 0; l < Lanes; l++) free_rows[l] = capacity / 2;
      reserved = 0;
      stored = 0;
      sbe_words = 0;
      dbe_cells = 0;
      dbe_words = 0;
    endfunction

    function int depth(int queue);
      return fifo[queue].size();
    endfunction

    function bit empty(int queue);
      return fifo[queue].size() == 0;
    endfunction

    function int queued();
      int total = 0;
      for (int q = 0; q < queues; q++) total += fifo[q].size();
      return total;
    endfunction

    function cell_t head(int queue);
      return cells[fifo[queue][0]];
    endfunction

    // unreserved free rows of the fuller lane
    function int unreserved();
      int fuller = (free_rows[0] < free_rows[1]) ? free_rows[0] : free_rows[1];
      return output_mode ? fuller : fuller - reserved;
    endfunction

    // lane of a starting cell, from the free rows at the start of the cycle
    function int choose_lane(int paired_read_lane);
      if (paired_read_lane >= 0) return 1 - paired_read_lane;
      return (free_rows[1] > free_rows[0]) ? 1 : 0;
    endfunction

    // a reader may be refused only for the paired writer's forced lane
    function bit skip(int queue, bit writer_starting);
      if (!output_mode || !writer_starting || empty(queue)) return 0;
      return free_rows[1-int'(head(queue).lane)] == 0;
    endfunction

    function bit reserve();
      reserved++;
      if (unreserved() < 0) begin
        last_error = $sformatf("reservation %0d beyond the free rows %0d and %0d", reserved,
                               free_rows[0], free_rows[1]);
        return 0;
      end
      return 1;
    endfunction

    // beat 0 of a cell; 0 when its lane has no row or no reservation covers it
    function bit enqueue(inout cell_t entry, input int lane);
      entry.serial = next_serial++;
      entry.lane   = 1'(lane);
      if (free_rows[lane] == 0) begin
        last_error = $sformatf("lane %0d has no free row", lane);
        return 0;
      end
      free_rows[lane]--;
      cells[int'(entry.serial)] = entry;
      fifo[int'(entry.queue)].push_back(int'(entry.serial));
      stored++;
      if (!output_mode) begin
        if (reserved == 0) begin
          last_error = "write without a reservation";
          return 0;
        end
        reserved--;
      end
      return 1;
    endfunction

    function cell_t dequeue(int queue);
      int serial = fifo[queue].pop_front();
      cell_t entry = cells[serial];
      cells.delete(serial);
      return entry;
    endfunction

    function void free(int lane);
      free_rows[lane]++;
      stored--;
    endfunction

    // a freed cell whose row the buffer no longer counts
    function void lose();
      stored--;
    endfunction
  endclass

endpackage
