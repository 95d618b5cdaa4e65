package akm_cell_pkg;
  import akm_pkg::*;

  localparam int CellBytes = BeatBytes * CellBeats;
  localparam int CellBits = CellBytes * 8;
  localparam int CrcBytes = CrcWidth / 8;
  localparam int CrcWords = CrcByte / 4;
  localparam int TagByte = 16;
  localparam int SourceByte = 20;
  localparam int PayloadByte = 24;

  typedef logic [CellBits-1:0] cell_t;
  typedef logic [BeatWidth-1:0] beat_t;

  // ingress corruption kinds
  typedef enum int {
    FaultNone,
    FaultFraming,
    FaultParity,
    FaultCrc,
    FaultDest
  } fault_e;

  // drop reasons, numbered as the ingress counters
  typedef enum int {
    DropAccepted = 0,
    DropFraming = 1,
    DropParity = 2,
    DropCrc = 3,
    DropDest = 4,
    DropLimit = 5
  } drop_e;

  // one cell as the testbench sends it
  class akm_cell;
    cell_t  data;
    int     ingress_port;
    int     egress_port;
    int     dest_module;
    int     dest_port;
    int     tag;
    int     sequence_number;
    fault_e fault;
    int     framing_beats;
    bit     sent;
    longint first_cycle;
    longint last_cycle;
  endclass

  // one cell as an egress port delivered it
  class akm_rx_cell;
    cell_t  data;
    int     beats;
    logic   tuser;
    int     egress_port;
    longint first_cycle;
    longint last_cycle;
  endclass

  // state shared between a source model and the test
  class akm_source_control;
    akm_cell pending      [$];
    akm_cell completed    [$];
    int      gap_percent       = 0;
    bit      abort_request     = 0;
    bit      busy              = 0;
    int      cells_sent        = 0;
  endclass

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyStalled
  } ready_mode_e;

  // state shared between a sink model and the test
  class akm_sink_control;
    ready_mode_e mode              = ReadyAlways;
    int          ready_percent     = 50;
    akm_rx_cell  received     [$];
    longint      beats             = 0;
    longint      cells             = 0;
  endclass

  // slicing-by-four tables of the reflected crc
  logic [CrcWidth-1:0] crc_table[4][256];
  bit crc_ready = 0;

  function automatic void crc_init();
    logic [CrcWidth-1:0] value;
    for (int i = 0; i < 256; i++) begin
      value = CrcWidth'(i);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        value = value[0] ? (value >> 1) ^ CrcPolyReflected : value >> 1;
      end
      crc_table[0][i] = value;
    end
    for (int i = 0; i < 256; i++) begin
      for (int t = 1; t < 4; t++) begin
        value = crc_table[t-1][i];
        crc_table[t][i] = (value >> 8) ^ crc_table[0][value[7:0]];
      end
    end
    crc_ready = 1;
  endfunction

  // crc-32 of the first length bytes of a cell, length a multiple of four
  function automatic logic [CrcWidth-1:0] crc32(input cell_t data, input int length);
    logic [CrcWidth-1:0] crc;
    if (!crc_ready) crc_init();
    crc = CrcInit;
    for (int w = 0; w < length / 4; w++) begin
      crc = crc ^ data[32*w+:32];
      crc = crc_table[3][crc[7:0]] ^ crc_table[2][crc[15:8]] ^
            crc_table[1][crc[23:16]] ^ crc_table[0][crc[31:24]];
    end
    return crc ^ CrcFinalXor;
  endfunction

  function automatic logic [CrcWidth-1:0] cell_crc(input cell_t data);
    return crc32(data, CrcByte);
  endfunction

  function automatic logic [CrcWidth-1:0] stored_crc(input cell_t data);
    return data[8*CrcByte+:CrcWidth];
  endfunction

  function automatic logic header_parity(input cell_t data);
    return ^data[HeaderBits-1:0];
  endfunction

  function automatic int byte_of(input cell_t data, input int index);
    return int'(data[8*index+:8]);
  endfunction

  function automatic beat_t beat_of(input cell_t data, input int beat);
    return data[BeatWidth*beat+:BeatWidth];
  endfunction

  function automatic int dest_field(input cell_t data);
    return int'(data[8*HdrDestByte+:FabricPortWidth]);
  endfunction

  function automatic int sequence_field(input cell_t data);
    return int'(data[8*HdrSeqByte+:16]);
  endfunction

  function automatic int tag_field(input cell_t data);
    return int'(data[8*TagByte+:32]);
  endfunction

  // fix parity bit and crc after the header or payload changed
  function automatic cell_t seal(input cell_t data);
    cell_t sealed;
    sealed = data;
    sealed[8*HdrParityByte+7] = 1'b0;
    sealed[8*HdrParityByte+7] = header_parity(sealed);
    sealed[8*CrcByte+:CrcWidth] = cell_crc(sealed);
    return sealed;
  endfunction

  function automatic cell_t build_data(input int dest_module, input int dest_port,
                                       input int sequence_number, input int flags, input int tag,
                                       input int ingress_port);
    cell_t data;
    for (int w = 0; w < CellBytes / 4; w++) data[32*w+:32] = $urandom();
    data[8*HdrDestByte+:8] = 8'((dest_module << PortWidth) | dest_port);
    data[8*HdrSeqByte+:16] = 16'(sequence_number);
    data[8*HdrFlagsByte+:8] = 8'(flags);
    data[8*TagByte+:32] = 32'(tag);
    data[8*SourceByte+:32] = 32'(ingress_port);
    return seal(data);
  endfunction

  // corruption of an already sealed cell
  function automatic cell_t corrupt_crc(input cell_t data);
    cell_t bad;
    int position;
    bad = data;
    position = 8 * PayloadByte + int'($urandom_range(8 * (CrcByte + CrcBytes - PayloadByte) - 1));
    bad[position] = ~bad[position];
    return bad;
  endfunction

  // flip a header bit outside the destination so that only parity fails
  function automatic cell_t corrupt_parity(input cell_t data);
    cell_t bad;
    int position;
    bad = data;
    position = 8 + int'($urandom_range(HeaderBits - 9));
    bad[position] = ~bad[position];
    bad[8*CrcByte+:CrcWidth] = cell_crc(bad);
    return bad;
  endfunction

endpackage
