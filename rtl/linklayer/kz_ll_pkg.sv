// Shared types, configuration and constants of the link layer

package kz_ll_pkg;

  import kz_pkg::*;

  // Sizes fixed by the link flit format
  localparam int unsigned NumPhyLanes = 4;
  localparam int unsigned ChunkWidth = 48;
  localparam int unsigned LinkFlitWidth = NumPhyLanes * ChunkWidth;
  localparam int unsigned SeqWidth = 6;
  localparam int unsigned SeqSpace = 1 << SeqWidth;
  localparam int unsigned Window = SeqSpace / 2;
  localparam int unsigned NakCountWidth = 4;
  localparam int unsigned MaxNakCount = 1 << NakCountWidth;
  localparam int unsigned AdaptiveCountWidth = 5;
  localparam int unsigned EscapeCountWidth = 4;
  localparam int unsigned ControlCountWidth = 1;
  localparam int unsigned CrcWidth = 24;
  localparam int unsigned SetCheckWidth = 8;
  localparam int unsigned PayloadBits = $bits(kz_flit_t) - 1;
  localparam int unsigned CheckedBits = LinkFlitWidth - CrcWidth;

  // CRC-24 over the 168 checked bits of a link flit, polynomial 0x864CFB, bit 167
  // first, zero start value, result inverted. The inversion keeps an all-zero
  // flit from passing.
  localparam logic [CrcWidth-1:0] CrcPoly = 24'h864CFB;
  localparam logic [CrcWidth-1:0] CrcXorOut = 24'hFFFFFF;

  // CRC-8 of a training set over its low 40 bits, polynomial 0x07, inverted
  localparam logic [SetCheckWidth-1:0] SetCheckPoly = 8'h07;
  localparam logic [SetCheckWidth-1:0] SetCheckXorOut = 8'hFF;
  localparam logic [7:0] SetMarker = 8'hB5;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [NumPhyLanes-1:0] phy_mask_t;
  typedef logic [$clog2(NumPhyLanes)-1:0] phy_index_t;
  typedef logic [ChunkWidth-1:0] chunk_t;

  // Build configuration and reset values of the programmable settings
  typedef struct packed {
    int unsigned ReplayDepth;
    int unsigned HoldDepth;
    int unsigned AdaptiveCredits;
    int unsigned EscapeCredits;
    int unsigned ControlCredits;
    int unsigned TestTime;
    int unsigned PhaseTimeout;
    int unsigned FlagCount;
    int unsigned TrainTimeout;
    int unsigned DownTime;
    int unsigned Backoff;
    int unsigned ReplayTimeout;
    int unsigned ReplayLimit;
    int unsigned NakRepeat;
    int unsigned ErrorWindow;
    int unsigned ErrorLimit;
    int unsigned RetrainWindow;
    int unsigned RetrainLimit;
  } kz_ll_cfg_t;

  localparam kz_ll_cfg_t KzLlDefaultCfg = '{
    ReplayDepth:     32,
    HoldDepth:       32,
    AdaptiveCredits: 16,
    EscapeCredits:   10,
    ControlCredits:  1,
    TestTime:        64,
    PhaseTimeout:    256,
    FlagCount:       16,
    TrainTimeout:    2048,
    DownTime:        16,
    Backoff:         256,
    ReplayTimeout:   128,
    ReplayLimit:     4,
    NakRepeat:       64,
    ErrorWindow:     4096,
    ErrorLimit:      16,
    RetrainWindow:   65536,
    RetrainLimit:    8
  };

  // Widths of the programmable settings
  localparam int unsigned TestTimeWidth = 10;
  localparam int unsigned PhaseTimeoutWidth = 12;
  localparam int unsigned FlagCountWidth = 8;
  localparam int unsigned TrainTimeoutWidth = 16;
  localparam int unsigned DownTimeWidth = 8;
  localparam int unsigned BackoffWidth = 16;
  localparam int unsigned ReplayTimeoutWidth = 12;
  localparam int unsigned ReplayLimitWidth = 4;
  localparam int unsigned NakRepeatWidth = 12;
  localparam int unsigned ErrorWindowWidth = 16;
  localparam int unsigned ErrorLimitWidth = 8;
  localparam int unsigned RetrainWindowWidth = 24;
  localparam int unsigned RetrainLimitWidth = 8;

  // Link flit
  typedef enum logic [1:0] {
    FlitReserved0 = 2'd0,
    FlitData      = 2'd1,
    FlitIdle      = 2'd2,
    FlitReserved3 = 2'd3
  } flit_kind_e;

  typedef struct packed {
    logic                     valid;
    seq_t                     first;
    logic [NakCountWidth-1:0] count_minus_one;
  } kz_ll_nak_t;

  typedef struct packed {
    logic [AdaptiveCountWidth-1:0] adaptive;
    logic [EscapeCountWidth-1:0]   escape;
    logic [ControlCountWidth-1:0]  control;
  } kz_ll_credits_t;

  // The router flit without its valid bit
  typedef logic [PayloadBits-1:0] payload_t;

  // Bit 0 is the first bit of lane 0, bits 191:168 are the CRC on lane 3
  typedef struct packed {
    logic [CrcWidth-1:0] crc;
    payload_t            payload;
    kz_ll_credits_t      credits;
    kz_ll_nak_t          nak;
    seq_t                ack;
    seq_t                seq;
    flit_kind_e          kind;
  } kz_ll_flit_t;

  // Training sets, one 48-bit chunk repeated on every lane
  typedef enum logic [1:0] {
    SetTest   = 2'd0,
    SetConfig = 2'd1,
    SetDown   = 2'd2,
    SetSpare  = 2'd3
  } set_kind_e;

  typedef struct packed {
    logic [SetCheckWidth-1:0] check;
    logic [7:0]               marker;
    logic [14:0]              reserved;
    logic                     retrain;
    logic                     flag;
    logic                     ready;
    seq_t                     expect_seq;
    phy_mask_t                good;
    phy_index_t               lane;
    set_kind_e                kind;
  } kz_ll_set_t;

  // Fields of a set that the sender fills, the lane fills the rest
  typedef struct packed {
    set_kind_e kind;
    logic      retrain;
    logic      flag;
    logic      ready;
    seq_t      expect_seq;
    phy_mask_t good;
  } kz_ll_set_fields_t;

  // One PHY lane in one cycle
  typedef struct packed {
    logic   valid;
    chunk_t data;
  } kz_ll_phy_lane_t;

  typedef kz_ll_phy_lane_t [NumPhyLanes-1:0] kz_ll_phy_t;

  // Link states and widths
  typedef enum logic [2:0] {
    StateDisabled = 3'd0,
    StateTrainTest = 3'd1,
    StateTrainConfig = 3'd2,
    StateActive = 3'd3,
    StateRetrainTest = 3'd4,
    StateRetrainConfig = 3'd5,
    StateDown = 3'd6
  } link_state_e;

  typedef enum logic [1:0] {
    WidthNone = 2'd0,
    WidthX1   = 2'd1,
    WidthX2   = 2'd2,
    WidthX4   = 2'd3
  } width_e;

  typedef enum logic [2:0] {
    RetrainNone     = 3'd0,
    RetrainLane     = 3'd1,
    RetrainError    = 3'd2,
    RetrainReplay   = 3'd3,
    RetrainFirmware = 3'd4,
    RetrainPartner  = 3'd5
  } retrain_cause_e;

  typedef enum logic [2:0] {
    DownNone         = 3'd0,
    DownLanes        = 3'd1,
    DownTrainFailed  = 3'd2,
    DownRetrainLimit = 3'd3,
    DownNotReady     = 3'd4,
    DownFirmware     = 3'd5,
    DownPartner      = 3'd6
  } down_cause_e;

  // Acknowledgment and NAK read from a good link flit of the partner
  typedef struct packed {
    logic       valid;
    seq_t       ack;
    kz_ll_nak_t nak;
  } kz_ll_peer_t;

  // Programmable settings from the registers
  typedef struct packed {
    logic [TestTimeWidth-1:0]      test_time;
    logic [PhaseTimeoutWidth-1:0]  phase_timeout;
    logic [FlagCountWidth-1:0]     flag_count;
    logic [TrainTimeoutWidth-1:0]  train_timeout;
    logic [DownTimeWidth-1:0]      down_time;
    logic [BackoffWidth-1:0]       backoff;
    logic [ReplayTimeoutWidth-1:0] replay_timeout;
    logic [ReplayLimitWidth-1:0]   replay_limit;
    logic [NakRepeatWidth-1:0]     nak_repeat;
    logic [ErrorWindowWidth-1:0]   error_window;
    logic [ErrorLimitWidth-1:0]    error_limit;
    logic [RetrainWindowWidth-1:0] retrain_window;
    logic [RetrainLimitWidth-1:0]  retrain_limit;
  } kz_ll_settings_t;

  // Control bits from the registers
  typedef struct packed {
    logic      enable;
    logic      retrain_request;
    phy_mask_t lane_mask;
  } kz_ll_control_t;

  // What the registers show of the link
  typedef struct packed {
    link_state_e    state;
    logic           link_up;
    width_e         tx_width;
    width_e         rx_width;
    phy_mask_t      tx_lanes;
    phy_mask_t      rx_lanes;
    logic           partner_ready;
    logic           router_ready;
    phy_mask_t      lane_ok;
    down_cause_e    last_down;
    retrain_cause_e last_retrain;
    seq_t           tx_next;
    seq_t           tx_ack;
    seq_t           rx_expect;
  } kz_ll_status_t;

  // Counter events, each at most one per cycle. Declared last field first, so
  // that crc_error is bit 0 and counter 0.
  typedef struct packed {
    logic flit_received;
    logic flit_sent;
    logic width_change;
    logic down_partner;
    logic down_firmware;
    logic down_not_ready;
    logic down_retrain_limit;
    logic down_train_failed;
    logic down_lanes;
    logic retrain_partner;
    logic retrain_firmware;
    logic retrain_replay;
    logic retrain_error;
    logic retrain_lane;
    logic replay_timer;
    logic replay_nak;
    logic nak_received;
    logic nak_sent;
    logic crc_error;
  } kz_ll_events_t;

  localparam int unsigned NumCounters = $bits(kz_ll_events_t);

  // Interrupt causes
  typedef struct packed {
    logic retrain;
    logic width_change;
    logic link_up;
    logic link_down;
  } kz_ll_irq_t;

  // Register map, byte addresses
  localparam logic [ApbAddrWidth-1:0] LlRegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] LlRegCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] LlRegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] LlRegCause = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] LlRegSequence = 12'h010;
  localparam logic [ApbAddrWidth-1:0] LlRegIrqStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] LlRegIrqEnable = 12'h018;
  localparam logic [ApbAddrWidth-1:0] LlRegTestTime = 12'h040;
  localparam logic [ApbAddrWidth-1:0] LlRegPhaseTimeout = 12'h044;
  localparam logic [ApbAddrWidth-1:0] LlRegFlagCount = 12'h048;
  localparam logic [ApbAddrWidth-1:0] LlRegTrainTimeout = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] LlRegDownTime = 12'h050;
  localparam logic [ApbAddrWidth-1:0] LlRegBackoff = 12'h054;
  localparam logic [ApbAddrWidth-1:0] LlRegReplayTimeout = 12'h058;
  localparam logic [ApbAddrWidth-1:0] LlRegReplayLimit = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] LlRegNakRepeat = 12'h060;
  localparam logic [ApbAddrWidth-1:0] LlRegErrorWindow = 12'h064;
  localparam logic [ApbAddrWidth-1:0] LlRegErrorLimit = 12'h068;
  localparam logic [ApbAddrWidth-1:0] LlRegRetrainWindow = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] LlRegRetrainLimit = 12'h070;
  // Counter i of kz_ll_events_t (its bit i) is at LlRegCounterBase + 4i
  localparam logic [ApbAddrWidth-1:0] LlRegCounterBase = 12'h100;
  localparam logic [ApbDataWidth-1:0] LinkId = 32'h4B5A_4C01;

  // CRC-24 of the checked bits of a link flit
  function automatic logic [CrcWidth-1:0] crc24(input logic [CheckedBits-1:0] data);
    logic [CrcWidth-1:0] remainder;
    logic                feedback;
    remainder = '0;
    for (int i = CheckedBits - 1; i >= 0; i--) begin
      feedback  = remainder[CrcWidth-1] ^ data[i];
      remainder = {remainder[CrcWidth-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
    end
    return remainder ^ CrcXorOut;
  endfunction

  // Check of a training set over its low 40 bits
  function automatic logic [SetCheckWidth-1:0] set_check(
    input logic [ChunkWidth-SetCheckWidth-1:0] data
  );
    logic [SetCheckWidth-1:0] remainder;
    logic                     feedback;
    remainder = '0;
    for (int i = ChunkWidth - SetCheckWidth - 1; i >= 0; i--) begin
      feedback  = remainder[SetCheckWidth-1] ^ data[i];
      remainder = {remainder[SetCheckWidth-2:0], 1'b0} ^ (feedback ? SetCheckPoly : '0);
    end
    return remainder ^ SetCheckXorOut;
  endfunction

  // A complete training set for one lane
  function automatic kz_ll_set_t make_set(input kz_ll_set_fields_t fields, input phy_index_t lane);
    kz_ll_set_t set;
    set            = '0;
    set.kind       = fields.kind;
    set.lane       = lane;
    set.good       = fields.good;
    set.expect_seq = fields.expect_seq;
    set.ready      = fields.ready;
    set.flag       = fields.flag;
    set.retrain    = fields.retrain;
    set.marker     = SetMarker;
    set.check      = set_check(set[ChunkWidth-SetCheckWidth-1:0]);
    return set;
  endfunction

  // A chunk that passes as a training set named for this lane
  function automatic logic set_is_good(input chunk_t chunk, input phy_index_t lane);
    // Only the checked fields are compared here
    /* verilator lint_off UNUSEDSIGNAL */
    kz_ll_set_t set;
    /* verilator lint_on UNUSEDSIGNAL */
    set = kz_ll_set_t'(chunk);
    return set.check == set_check(chunk[ChunkWidth-SetCheckWidth-1:0])
        && set.marker == SetMarker && set.reserved == '0 && set.lane == lane;
  endfunction

  // Sequence distance b - a modulo the sequence space
  function automatic seq_t seq_distance(input seq_t from_seq, input seq_t to_seq);
    return to_seq - from_seq;
  endfunction

endpackage
