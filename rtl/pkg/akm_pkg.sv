package akm_pkg;

  // fabric limits
  localparam int MaxModules = 8;
  localparam int MaxPorts = 8;
  localparam int ModuleWidth = 3;
  localparam int PortWidth = 3;
  localparam int VoqWidth = ModuleWidth + PortWidth;
  localparam int FabricPortWidth = ModuleWidth + PortWidth;

  // schemes
  typedef enum logic [1:0] {
    SchemeCrrd   = 2'd0,
    SchemeCmsd   = 2'd1,
    SchemeCrrdOg = 2'd2
  } scheme_e;

  // cells and slots
  localparam int BeatWidth = 256;
  localparam int BeatBytes = BeatWidth / 8;
  localparam int CellBeats = 8;
  localparam int BeatIndexWidth = 3;
  localparam int SlotCycles = 8;
  localparam int SlotCycleWidth = 3;
  localparam int SlotWidth = 16;
  localparam int LastSlotCycle = SlotCycles - 1;

  // header fields, byte offsets within beat 0
  localparam int HdrDestByte = 0;
  localparam int HdrSeqByte = 2;
  localparam int HdrFlagsByte = 4;
  localparam int HdrParityByte = 15;
  localparam int HeaderBits = 128;
  localparam int CrcWidth = 32;
  localparam int CrcByte = 252;
  localparam logic [CrcWidth-1:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [CrcWidth-1:0] CrcFinalXor = 32'hFFFF_FFFF;
  localparam logic [CrcWidth-1:0] CrcPolyReflected = 32'hEDB8_8320;

  // buffer storage
  localparam int Banks = 2 * CellBeats;
  localparam int Lanes = 2;
  localparam int EccDataWidth = 64;
  localparam int EccCheckWidth = 8;
  localparam int EccWords = BeatWidth / EccDataWidth;
  localparam int BankWordWidth = EccWords * (EccDataWidth + EccCheckWidth);
  localparam int ImCellCapacity = 2048;
  localparam int OmCellsPerPair = 8;

  // pipeline latencies in cycles
  // buffer read: address at the beat's cycle, corrected beat registered two cycles later
  localparam int BufReadLatency = 2;
  // im read address of beat b to om bank write of beat b
  localparam int ImToOmLatency = 5;
  // im read address of beat b to the beat on the im output link register
  localparam int ImToLinkLatency = 3;
  // im read address of beat b to the beat on the cm output link register
  localparam int ImToCmOutLatency = 4;

  // phase-2 message cycles within the slot
  localparam int RequestCycle = 0;
  localparam int GrantCycle = 4;
  localparam int AcceptCycle = 7;

  // dispatch notices leave the im in cycle 0 of the data slot and reach the link receivers
  // through the om input register one cycle later
  localparam int NoticeReceiveCycle = 1;

  // credits
  localparam int CreditWidth = 4;
  localparam int EpochWidth = 2;

  // scheduling messages on link LI(i,r)
  typedef struct packed {
    logic                   valid;
    logic [ModuleWidth-1:0] module_index;
    logic                   parity;
  } request_t;

  typedef struct packed {
    logic                   valid;
    logic                   open;
    logic [ModuleWidth-1:0] module_index;
    logic                   parity;
  } grant_t;

  typedef struct packed {
    logic                   valid;
    logic                   open;
    logic [ModuleWidth-1:0] module_index;
    logic                   parity;
  } accept_t;

  // data link sideband
  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic [ModuleWidth-1:0] source;
    logic                   poison;
    logic                   parity;
  } link_side_t;

  // credit and resync reply message of one egress port
  typedef struct packed {
    logic                   valid;
    logic                   reply;
    logic [ModuleWidth-1:0] source;
    logic [EpochWidth-1:0]  epoch;
    logic [CreditWidth-1:0] count;
    logic                   parity;
  } credit_msg_t;

  // error and statistics events
  typedef enum logic [5:0] {
    EvNone               = 6'd0,
    EvIngressFraming     = 6'd1,
    EvIngressParity      = 6'd2,
    EvIngressCrc         = 6'd3,
    EvIngressDest        = 6'd4,
    EvIngressLimit       = 6'd5,
    EvBufferSbe          = 6'd8,
    EvBufferDbe          = 6'd9,
    EvBufferDoubleAlloc  = 6'd10,
    EvBufferDoubleFree   = 6'd11,
    EvBufferConservation = 6'd12,
    EvBufferEmptyRead    = 6'd13,
    EvRequestParity      = 6'd16,
    EvGrantParity        = 6'd17,
    EvAcceptParity       = 6'd18,
    EvAcceptMismatch     = 6'd19,
    EvNoticeParity       = 6'd20,
    EvCreditParity       = 6'd21,
    EvLinkCrc            = 6'd24,
    EvLinkSideband       = 6'd25,
    EvLinkLost           = 6'd26,
    EvLinkUnexpected     = 6'd27,
    EvLinkPoison         = 6'd28,
    EvEgressBadCell      = 6'd29,
    EvWatchdog           = 6'd32,
    EvResyncStart        = 6'd33,
    EvResyncTimeout      = 6'd34,
    EvCmMaskAuto         = 6'd35,
    EvCmThreshold        = 6'd36
  } event_code_e;

  localparam int EventLocationWidth = 10;
  localparam int EventDetailWidth = 16;

  typedef struct packed {
    event_code_e                   code;
    logic [EventLocationWidth-1:0] location;
    logic [EventDetailWidth-1:0]   detail;
    logic [SlotWidth-1:0]          slot;
  } event_t;

  // events lost in one cycle, and the masking charges of one cm in one cycle
  localparam int DroppedWidth = 12;
  localparam int ChargeWidth = 4;
  localparam int LinkErrorKinds = 4;

  typedef enum logic [1:0] {
    LinkErrorCrc        = 2'd0,
    LinkErrorSideband   = 2'd1,
    LinkErrorLost       = 2'd2,
    LinkErrorUnexpected = 2'd3
  } link_error_e;

  // link errors come from one receiver per cm and om, so they carry one kind
  typedef struct packed {
    link_error_e            link_kind;
    logic [ChargeWidth-1:0] link;
    logic [ChargeWidth-1:0] message;
  } charge_t;

  // control broadcast from the register block and fault manager
  localparam int VoqLimitWidth = 10;
  localparam int IterationWidth = 2;
  localparam int WatchdogWidth = 16;
  localparam int ResyncTimeoutWidth = 8;
  localparam int MinResyncTimeout = 8;

  typedef enum logic [1:0] {
    ResyncPort   = 2'd0,
    ResyncModule = 2'd1,
    ResyncAll    = 2'd2
  } resync_scope_e;

  // mask_update and resync_update are valid for one cycle of a slot t and
  // take effect at slot t + 2 in every unit
  typedef struct packed {
    logic                          sched_enable;
    logic [IterationWidth-1:0]     iterations_minus_one;
    logic [VoqLimitWidth-1:0]      voq_limit;
    logic [WatchdogWidth-1:0]      watchdog_threshold;
    logic [ResyncTimeoutWidth-1:0] resync_timeout;
    logic                          mask_update;
    logic [MaxModules-1:0]         mask_value;
    logic                          resync_update;
    resync_scope_e                 resync_scope;
    logic [FabricPortWidth-1:0]    resync_index;
  } ctrl_t;

  // indirect register space
  localparam int IndAddrWidth = 16;
  localparam int IndDataWidth = 32;

  typedef enum logic [3:0] {
    IndIngress  = 4'h1,
    IndEgress   = 4'h2,
    IndImBuffer = 4'h3,
    IndOmBuffer = 4'h4,
    IndVoq      = 4'h5,
    IndMatcher  = 4'h6,
    IndCentral  = 4'h7,
    IndLink     = 4'h8,
    IndFault    = 4'h9
  } ind_space_e;

  function automatic logic request_parity(input request_t message);
    return ^{message.valid, message.module_index};
  endfunction

  function automatic logic grant_parity(input grant_t message);
    return ^{message.valid, message.open, message.module_index};
  endfunction

  function automatic logic accept_parity(input accept_t message);
    return ^{message.valid, message.open, message.module_index};
  endfunction

  function automatic logic link_side_parity(input link_side_t side);
    return ^{side.valid, side.first, side.source, side.poison};
  endfunction

  function automatic logic credit_parity(input credit_msg_t message);
    return ^{message.valid, message.reply, message.source, message.epoch, message.count};
  endfunction

  // beat index of a writer or reader of phase at a slot cycle
  function automatic logic [BeatIndexWidth-1:0] beat_index(
      input logic [SlotCycleWidth-1:0] slot_cycle, input int phase);
    return BeatIndexWidth'(slot_cycle - SlotCycleWidth'(phase));
  endfunction

  // slot cycle at which central module r switches its crossbar, modulo 8 by truncation
  function automatic logic [SlotCycleWidth-1:0] crossbar_switch_cycle(
      input logic [ModuleWidth-1:0] central_index);
    return SlotCycleWidth'(central_index) + SlotCycleWidth'(ImToLinkLatency);
  endfunction

  // om write phase of cm link r
  function automatic int om_writer_phase(input int central_index);
    return (central_index + ImToOmLatency) % SlotCycles;
  endfunction

endpackage
