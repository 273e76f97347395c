// Shared types, configuration and constants of the all-reduce engine

package kz_ar_pkg;

  // Constants serve units and testbenches, and not every unit reads each one
  /* verilator lint_off UNUSEDPARAM */

  import kz_pkg::DataWidth;
  import kz_pkg::HeaderWidth;
  import kz_pkg::NodeWidth;
  import kz_pkg::node_t;

  // Sizes fixed by the packet formats
  localparam int unsigned PieceBytes = 128;
  localparam int unsigned FlitBytes = DataWidth / 8;
  localparam int unsigned FlitsPerPiece = PieceBytes / FlitBytes;
  localparam int unsigned CollWidth = 16;
  localparam int unsigned PieceWidth = 24;
  localparam int unsigned SeqWidth = 24;
  localparam int unsigned StepWidth = 4;
  localparam int unsigned RankWidth = 4;
  localparam int unsigned RingWidth = 5;
  localparam int unsigned CountWidth = 28;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned CauseWidth = 4;
  localparam int unsigned AckBitmapWidth = 32;
  localparam int unsigned PieceLenWidth = $clog2(PieceBytes + 1);
  localparam int unsigned FlitIdxWidth = $clog2(FlitsPerPiece);
  localparam int unsigned NumDims = 3;
  localparam int unsigned NumPhases = 6;

  // Memory bus
  localparam int unsigned AxiAddrWidth = 48;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 1;
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BeatsPerPiece = PieceBytes / BeatBytes;
  localparam int unsigned FlitsPerBeat = AxiDataWidth / DataWidth;
  localparam int unsigned PieceShift = $clog2(PieceBytes);

  // Cycles from valid_i to valid_o of the reduction unit
  localparam int unsigned ReduceLatency = 5;

  // Timers and limits set by firmware
  localparam int unsigned TimeWidth = 20;
  localparam int unsigned LimitWidth = 8;
  localparam int unsigned CoalesceWidth = 8;

  typedef logic [CollWidth-1:0] coll_t;
  typedef logic [PieceWidth-1:0] piece_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [RingWidth-1:0] ring_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [PieceLenWidth-1:0] piece_len_t;
  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef logic [TimeWidth-1:0] time_t;
  typedef logic [LimitWidth-1:0] limit_t;

  // A buffer base taken apart for the piece address (see piece_addr)
  localparam int unsigned PieceAddrTop = PieceShift + PieceWidth;
  typedef logic [AxiAddrWidth-PieceAddrTop-1:0] addr_high_t;

  typedef struct packed {
    addr_high_t high;
    addr_high_t high_inc;
    piece_t     low;
  } piece_base_t;

  // Low half of the piece number's add and its carry (see piece_addr)
  localparam int unsigned PieceHalf = PieceWidth / 2;
  typedef logic [PieceHalf:0] addr_low_t;

  // Build configuration
  typedef struct packed {
    int unsigned Window;
    int unsigned RecvSlots;
    int unsigned OperandSlots;
    int unsigned TxReadSlots;
    int unsigned FwdSlots;
    int unsigned MaxReads;
    int unsigned MaxWrites;
    int unsigned DescDepth;
    int unsigned ComplDepth;
    int unsigned CtrlDepth;
    int unsigned HostPackets;
  } kz_ar_cfg_t;

  localparam kz_ar_cfg_t KzArDefaultCfg = '{
    Window:       16,
    RecvSlots:    32,
    OperandSlots: 32,
    TxReadSlots:  16,
    FwdSlots:     8,
    MaxReads:     32,
    MaxWrites:    16,
    DescDepth:    4,
    ComplDepth:   4,
    CtrlDepth:    4,
    HostPackets:  2
  };

  // Element types and operations
  typedef enum logic [1:0] {
    TypeInt32 = 2'd0,
    TypeFp32  = 2'd1,
    TypeBf16  = 2'd2
  } dtype_e;

  typedef enum logic [1:0] {
    OpSum = 2'd0,
    OpMax = 2'd1,
    OpMin = 2'd2
  } op_e;

  // Phases in schedule order. Dimensions with a ring of one are skipped, and
  // PhaseCopy runs alone when every ring is of one.
  typedef enum logic [2:0] {
    PhaseRsX  = 3'd0,
    PhaseRsY  = 3'd1,
    PhaseRsZ  = 3'd2,
    PhaseAgZ  = 3'd3,
    PhaseAgY  = 3'd4,
    PhaseAgX  = 3'd5,
    PhaseCopy = 3'd6
  } phase_e;

  // Completion status and error causes
  typedef enum logic [CauseWidth-1:0] {
    CauseNone       = 4'd0,
    CauseRetryLimit = 4'd1,
    CauseProbeLimit = 4'd2,
    CauseMemory     = 4'd3,
    CauseDescriptor = 4'd4,
    CauseFirmware   = 4'd5,
    CauseAbortPkt   = 4'd6,
    CauseFlushed    = 4'd7,
    CauseDisabled   = 4'd8
  } cause_e;

  // Engine packet kinds
  typedef enum logic [2:0] {
    KindData   = 3'd0,
    KindAck    = 3'd1,
    KindWait   = 3'd2,
    KindProbe  = 3'd3,
    KindAnswer = 3'd4,
    KindAbort  = 3'd5
  } kind_e;

  // Engine header, head flit bits 127:48 above the router's header. The
  // collective bit is bit 48 of the flit.
  localparam int unsigned EngineHeadWidth = DataWidth - HeaderWidth;
  localparam int unsigned KindFieldsWidth = EngineHeadWidth - 1 - 3 - CollWidth - 3;

  typedef struct packed {
    logic [4:0] reserved;
    piece_t     piece;
    seq_t       seq;
    step_t      step;
  } kz_ar_data_fields_t;

  typedef struct packed {
    logic                      whole;
    logic [AckBitmapWidth-1:0] bitmap;
    seq_t                      count;
  } kz_ar_ack_fields_t;

  typedef struct packed {
    logic [KindFieldsWidth-NodeWidth-CauseWidth-1:0] reserved;
    node_t                                           origin;
    cause_e                                          cause;
  } kz_ar_abort_fields_t;

  typedef struct packed {
    logic [KindFieldsWidth-1:0] fields;
    phase_e                     phase;
    coll_t                      coll;
    kind_e                      kind;
    logic                       coll_bit;
  } kz_ar_head_t;

  // One-flit control packet request: destination and engine header
  typedef struct packed {
    node_t       dest;
    kz_ar_head_t head;
  } kz_ar_ctrl_t;

  // Flit streams inside the engine. The head flit carries the router header
  // with the destination in its low bits, as on the router's local port.
  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 last;
  } kz_ar_flit_t;

  // Descriptor as posted by firmware
  typedef struct packed {
    addr_t  src;
    addr_t  dst;
    count_t count;
    dtype_e dtype;
    op_e    op;
    tag_t   tag;
  } kz_ar_desc_t;

  // Completion record
  typedef struct packed {
    coll_t  coll;
    tag_t   tag;
    cause_e cause;
  } kz_ar_compl_t;

  // Communicator, rings indexed x, y, z
  typedef struct packed {
    node_t                self;
    ring_t [NumDims-1:0]  size;
    rank_t [NumDims-1:0]  rank;
    node_t [NumDims-1:0]  succ;
    node_t [NumDims-1:0]  pred;
  } kz_ar_comm_t;

  // Settings from the registers
  typedef struct packed {
    logic                     enable;
    kz_ar_comm_t              comm;
    time_t                    retx_time;
    limit_t                   retry_limit;
    time_t                    recv_timeout;
    logic [CoalesceWidth-1:0] ack_coalesce;
  } kz_ar_settings_t;

  // Phase context from the scheduler to the transmitter and receiver. Chunk j of
  // the region covers pieces [base + j * chunk, base + (j + 1) * chunk) clipped
  // to the region's end, and is empty where it starts at or past the end.
  typedef struct packed {
    logic       valid;
    coll_t      coll;
    phase_e     phase;
    logic       gather;
    logic       first_rs;
    logic       last;
    ring_t      k;
    rank_t      rank;
    node_t      succ;
    node_t      pred;
    piece_t     region_base;
    piece_t     region_end;
    piece_t     chunk;
    piece_t     num_pieces;
    piece_len_t last_len;
    seq_t       send_total;
    seq_t       recv_total;
    seq_t       send_first;
    addr_t      src;
    addr_t      dst;
    dtype_e     dtype;
    op_e        op;
  } kz_ar_phase_t;

  // Identity of a phase for classification
  typedef struct packed {
    logic   valid;
    coll_t  coll;
    phase_e phase;
  } kz_ar_phase_id_t;

  // Acknowledgment and wait state seen by the transmitter
  typedef struct packed {
    logic                      valid;
    node_t                     src;
    coll_t                     coll;
    phase_e                    phase;
    kind_e                     kind;
    kz_ar_ack_fields_t         ack;
  } kz_ar_reply_t;

  // Memory requests of one piece each
  typedef logic [$clog2(KzArDefaultCfg.OperandSlots)-1:0] mem_tag_t;

  typedef struct packed {
    addr_t      addr;
    piece_len_t len;
    mem_tag_t   tag;
  } kz_ar_rd_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    mem_tag_t                tag;
    logic                    last;
    logic                    error;
  } kz_ar_rd_data_t;

  typedef struct packed {
    addr_t      addr;
    piece_len_t len;
  } kz_ar_wr_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic                    last;
  } kz_ar_wr_data_t;

  // Copy job when every ring is of one
  typedef struct packed {
    addr_t      src;
    addr_t      dst;
    piece_t     num_pieces;
    piece_len_t last_len;
  } kz_ar_copy_t;

  // AXI4 bundles, one ID, INCR bursts of one piece
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    addr_t                 addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } kz_ar_axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } kz_ar_axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } kz_ar_axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } kz_ar_axi_r_t;

  typedef struct packed {
    logic          aw_valid;
    kz_ar_axi_ax_t aw;
    logic          w_valid;
    kz_ar_axi_w_t  w;
    logic          b_ready;
    logic          ar_valid;
    kz_ar_axi_ax_t ar;
    logic          r_ready;
  } kz_ar_axi_req_t;

  typedef struct packed {
    logic         aw_ready;
    logic         w_ready;
    logic         b_valid;
    kz_ar_axi_b_t b;
    logic         ar_ready;
    logic         r_valid;
    kz_ar_axi_r_t r;
  } kz_ar_axi_rsp_t;

  // Counter events, one pulse per event and cycle unless a field is a count
  typedef enum int unsigned {
    CntDataSent     = 0,
    CntDataRecv     = 1,
    CntCtrlSent     = 2,
    CntCtrlRecv     = 3,
    CntRetransmit   = 4,
    CntWaitSent     = 5,
    CntWaitRecv     = 6,
    CntProbeSent    = 7,
    CntProbeRecv    = 8,
    CntAbortSent    = 9,
    CntAbortRelayed = 10,
    CntDuplicate    = 11,
    CntEarlyKept    = 12,
    CntEarlyDropped = 13,
    CntStale        = 14,
    CntEjected      = 15,
    CntHostCollBit  = 16,
    CntMemError     = 17
  } counter_e;

  localparam int unsigned NumCounters = 18;

  typedef logic [NumCounters-1:0] kz_ar_events_t;

  // Error report of a unit to the scheduler
  typedef struct packed {
    logic   valid;
    cause_e cause;
    node_t  peer;
    step_t  step;
  } kz_ar_error_t;

  // Abort packet seen on egress
  typedef struct packed {
    logic   valid;
    coll_t  coll;
    cause_e cause;
    node_t  origin;
    node_t  src;
  } kz_ar_abort_in_t;

  // Wrap-aware order of collective numbers: a is later than b, that is a - b
  // is neither zero nor negative. The sign of the difference is taken from
  // two upper-half subtracts, chosen by the borrow of the lower half, so that
  // no borrow runs further than half the number, whatever adder synthesis
  // builds. The abort check puts this compare in front of a wide fan-out.
  localparam int unsigned CollHalf = CollWidth / 2;

  function automatic logic coll_after(input coll_t a, input coll_t b);
    logic [CollHalf:0] low;
    logic [CollWidth-CollHalf-1:0] high;
    logic [CollWidth-CollHalf-1:0] high_borrow;
    low = {1'b0, a[CollHalf-1:0]} - {1'b0, b[CollHalf-1:0]};
    high = a[CollWidth-1:CollHalf] - b[CollWidth-1:CollHalf];
    high_borrow = a[CollWidth-1:CollHalf] - b[CollWidth-1:CollHalf] - 1'b1;
    return a != b && !(low[CollHalf] ? high_borrow[CollWidth-CollHalf-1] :
        high[CollWidth-CollHalf-1]);
  endfunction

  // Bytes of a piece
  function automatic piece_len_t piece_len(input piece_t piece, input piece_t num_pieces,
                                           input piece_len_t last_len);
    return (piece == num_pieces - 1'b1) ? last_len : piece_len_t'(PieceBytes);
  endfunction

  // Parts of a buffer base, formed where the base is taken: the bits a piece
  // number adds to, and the bits above them as they are and plus one. Buffers
  // are piece-aligned, so the bits below are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic piece_base_t piece_base(input addr_t base);
    piece_base_t parts;
    parts.high     = base[AxiAddrWidth-1:PieceAddrTop];
    parts.high_inc = parts.high + 1'b1;
    parts.low      = base[PieceAddrTop-1:PieceShift];
    return parts;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte address of a piece of a buffer, in two adds of half the piece number
  // each, a cycle apart. The first adds the low half and keeps its carry. The
  // second adds the high half, and its carry picks the bits above from the two
  // ready values. No carry then runs further than half the piece number in a
  // cycle, whatever adder synthesis builds.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_low_t piece_addr_low(input piece_base_t base, input piece_t piece);
    return {1'b0, base.low[PieceHalf-1:0]} + {1'b0, piece[PieceHalf-1:0]};
  endfunction

  function automatic addr_t piece_addr(input piece_base_t base, input piece_t piece,
                                       input addr_low_t low);
    logic [PieceWidth-PieceHalf:0] upper;
    upper = {1'b0, base.low[PieceWidth-1:PieceHalf]} + {1'b0, piece[PieceWidth-1:PieceHalf]} +
        (PieceWidth - PieceHalf + 1)'(low[PieceHalf]);
    return {
      upper[PieceWidth-PieceHalf] ? base.high_inc : base.high,
      upper[PieceWidth-PieceHalf-1:0],
      low[PieceHalf-1:0],
      PieceShift'(0)
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Body flits of a data packet
  function automatic logic [FlitIdxWidth:0] body_flits(input piece_len_t len);
    return (FlitIdxWidth + 1)'((len + piece_len_t'(FlitBytes - 1)) >> $clog2(FlitBytes));
  endfunction

  // Dimension of a phase
  function automatic logic [1:0] phase_dim(input phase_e phase);
    unique case (phase)
      PhaseRsX, PhaseAgX: return 2'd0;
      PhaseRsY, PhaseAgY: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Engine header of a head flit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kz_ar_head_t head_of(input logic [DataWidth-1:0] data);
    return kz_ar_head_t'(data[DataWidth-1:HeaderWidth]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
