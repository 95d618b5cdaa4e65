package akm_crc32_pkg;
  import akm_pkg::*;

  // the last beat carries 28 data bytes, then the crc
  localparam int CrcLastBeatBytes = CrcByte - (CellBeats - 1) * BeatBytes;
  localparam int CrcLastBeatWidth = 8 * CrcLastBeatBytes;
  localparam int CrcInputWidth = CrcWidth + BeatWidth;
  // bytes 252 to 255 of the last beat hold the crc, least significant byte first
  localparam int CrcFieldLsb = CrcLastBeatWidth;

  // one row per crc bit, one column per input bit of {data, crc}
  typedef logic [CrcInputWidth-1:0] crc_row_t;
  typedef crc_row_t [CrcWidth-1:0] crc_matrix_t;

  // Build the matrix at elaboration by running the bit-serial register on every unit input.
  // The update is linear over GF(2), so each next-state bit is the xor of the inputs in its row.
  function automatic crc_matrix_t crc_matrix(input int data_bits);
    crc_matrix_t                matrix;
    logic        [CrcWidth-1:0] state;
    logic                       feedback;
    for (int row = 0; row < CrcWidth; row++) matrix[row] = '0;
    for (int column = 0; column < CrcWidth + data_bits; column++) begin
      state = '0;
      if (column < CrcWidth) state[column] = 1'b1;
      for (int position = 0; position < data_bits; position++) begin
        feedback = state[0] ^ (column == CrcWidth + position);
        state = state >> 1;
        if (feedback) state = state ^ CrcPolyReflected;
      end
      for (int row = 0; row < CrcWidth; row++) matrix[row][column] = state[row];
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CrcBeatMatrix = crc_matrix(BeatWidth);
  localparam crc_matrix_t CrcLastBeatMatrix = crc_matrix(CrcLastBeatWidth);

  // register after a full beat, byte 0 in data[7:0] first
  function automatic logic [CrcWidth-1:0] crc32_beat(input logic [CrcWidth-1:0] crc,
                                                     input logic [BeatWidth-1:0] data);
    logic [CrcWidth-1:0] next;
    for (int row = 0; row < CrcWidth; row++) next[row] = ^(CrcBeatMatrix[row] &{data, crc});
    return next;
  endfunction

  // register after the 28 data bytes of the last beat
  function automatic logic [CrcWidth-1:0] crc32_last_beat(input logic [CrcWidth-1:0] crc,
                                                          input logic [CrcLastBeatWidth-1:0] data);
    logic [CrcWidth-1:0] next;
    for (int row = 0; row < CrcWidth; row++) begin
      next[row] = ^(CrcLastBeatMatrix[row] &{{(BeatWidth - CrcLastBeatWidth) {1'b0}}, data, crc});
    end
    return next;
  endfunction

  // final value as the cell carries it
  function automatic logic [CrcWidth-1:0] crc32_result(input logic [CrcWidth-1:0] crc);
    return crc ^ CrcFinalXor;
  endfunction

endpackage
