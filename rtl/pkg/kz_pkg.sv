// Shared types, configuration and constants of the router

// Build options, overridden on the command line for the reduced builds
`ifndef KZ_DETOUR_TABLE
`define KZ_DETOUR_TABLE 1'b1
`endif
`ifndef KZ_CONTROL_RELAY
`define KZ_CONTROL_RELAY 1'b1
`endif

package kz_pkg;

  // Sizes fixed by the fabric
  localparam int unsigned NumPorts = 7;
  localparam int unsigned NumNetPorts = 6;
  localparam int unsigned NumLanes = 3;
  localparam int unsigned PortWidth = 3;
  localparam int unsigned DataWidth = 128;
  localparam int unsigned CoordWidth = 4;
  localparam int unsigned RadixWidth = 5;
  localparam int unsigned NodeWidth = 3 * CoordWidth;
  localparam int unsigned NumNodes = 1 << NodeWidth;
  localparam int unsigned HopWidth = 8;
  localparam int unsigned EpochWidth = 4;
  localparam int unsigned MaxPacketFlits = 9;
  localparam int unsigned ThresholdWidth = 12;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned TableIndexWidth = NodeWidth;
  localparam int unsigned BitmapWordWidth = 32;
  localparam int unsigned BitmapWords = NumNodes / BitmapWordWidth;
  localparam int unsigned BitmapIndexWidth = $clog2(BitmapWords);
  localparam int unsigned ThrottleWidth = 6;
  localparam int unsigned PayloadWidth = DataWidth - 48;
  localparam int unsigned ResidentWidth = 8;
  localparam int unsigned BankEventWidth = 24;
  localparam int unsigned DeltaWidth = 4;

  // Port numbering. The network ports are named for readers and testbenches,
  // the RTL indexes them by number.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned PortLocal = 0;
  localparam int unsigned PortXPlus = 1;
  localparam int unsigned PortXMinus = 2;
  localparam int unsigned PortYPlus = 3;
  localparam int unsigned PortYMinus = 4;
  localparam int unsigned PortZPlus = 5;
  localparam int unsigned PortZMinus = 6;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [NumPorts-1:0] port_mask_t;
  typedef logic [NumNetPorts-1:0] net_mask_t;
  typedef logic [PortWidth-1:0] port_index_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [HopWidth-1:0] hops_t;
  typedef logic [ThresholdWidth-1:0] threshold_t;
  typedef logic [RadixWidth-1:0] radix_t;

  typedef enum logic [1:0] {
    LaneAdaptive = 2'd0,
    LaneEscape   = 2'd1,
    LaneControl  = 2'd2
  } lane_e;

  typedef logic [NumLanes-1:0] lane_mask_t;

  // Build configuration
  typedef struct packed {
    int unsigned AdaptiveDepth;
    int unsigned EscapeDepth;
    int unsigned ControlDepth;
    int unsigned EgressAdaptiveDepth;
    int unsigned EgressEscapeDepth;
    int unsigned LinkHoldCycles;
    int unsigned LinkSettleCycles;
    int unsigned MailboxDepth;
    int unsigned EventDepth;
    int unsigned BankEventBits;
    bit          DetourTable;
    bit          ControlRelay;
  } kz_cfg_t;

  localparam kz_cfg_t KzDefaultCfg = '{
    AdaptiveDepth:       16,
    EscapeDepth:         10,
    ControlDepth:        1,
    EgressAdaptiveDepth: 16,
    EgressEscapeDepth:   10,
    LinkHoldCycles:      32,
    LinkSettleCycles:    16,
    MailboxDepth:        4,
    EventDepth:          16,
    BankEventBits:       BankEventWidth,
    DetourTable:         `KZ_DETOUR_TABLE,
    ControlRelay:        `KZ_CONTROL_RELAY
  };

  // Node address, x in the low bits
  typedef struct packed {
    logic [CoordWidth-1:0] z;
    logic [CoordWidth-1:0] y;
    logic [CoordWidth-1:0] x;
  } node_t;

  // Why a packet left the network at a router that is not its destination
  typedef enum logic [1:0] {
    EjectNone     = 2'd0,
    EjectLostPath = 2'd1,
    EjectTimeout  = 2'd2
  } eject_cause_e;

  // Head flit header, in the low bits of the data. A neighbour control
  // message names its output port in nbr_port at the sending router.
  typedef struct packed {
    logic [2:0]   reserved;
    port_index_t  nbr_port;
    eject_cause_e eject_cause;
    logic         reinject;
    logic         neighbour;
    logic         control;
    epoch_t       epoch;
    logic         phase;
    hops_t        hops;
    node_t        src;
    node_t        dest;
  } kz_header_t;

  localparam int unsigned HeaderWidth = $bits(kz_header_t);

  // Link flit and credit bundles
  typedef struct packed {
    logic                 valid;
    lane_e                lane;
    logic                 head;
    logic                 tail;
    logic                 poison;
    logic [DataWidth-1:0] data;
  } kz_flit_t;

  typedef struct packed {
    lane_mask_t credit;
  } kz_credit_t;

  // AXI4-Stream bundles
  typedef struct packed {
    logic first;
    logic reinject;
  } kz_axis_in_user_t;

  typedef struct packed {
    logic         first;
    logic         reinject;
    eject_cause_e cause;
    logic         control;
  } kz_axis_out_user_t;

  typedef struct packed {
    logic                 tvalid;
    logic [DataWidth-1:0] tdata;
    logic                 tlast;
    kz_axis_in_user_t     tuser;
  } kz_axis_in_req_t;

  typedef struct packed {
    logic                 tvalid;
    logic [DataWidth-1:0] tdata;
    logic                 tlast;
    kz_axis_out_user_t    tuser;
  } kz_axis_out_req_t;

  typedef struct packed {
    logic tready;
  } kz_axis_rsp_t;

  // APB4 bundles
  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbAddrWidth-1:0] paddr;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
    logic [2:0]              pprot;
  } kz_apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } kz_apb_rsp_t;

  // Configuration from the registers
  typedef struct packed {
    logic                     enable;
    node_t                    self;
    radix_t                   radix_x;
    radix_t                   radix_y;
    radix_t                   radix_z;
    hops_t                    hop_budget;
    threshold_t               threshold;
    logic [ThrottleWidth-1:0] throttle_gap;
    logic                     report_enable;
    node_t                    report_dest;
  } kz_node_cfg_t;

  // Table banks
  typedef enum logic [1:0] {
    BankFree     = 2'd0,
    BankLoaded   = 2'd1,
    BankCurrent  = 2'd2,
    BankDraining = 2'd3
  } bank_state_e;

  typedef struct packed {
    bank_state_e state;
    epoch_t      epoch;
    logic        region;
  } kz_bank_t;

  // Table entry, detour mask dropped in the build without it
  typedef struct packed {
    net_mask_t detour;
    net_mask_t up;
    net_mask_t down;
  } kz_entry_t;

  localparam int unsigned FullEntryWidth = $bits(kz_entry_t);
  localparam int unsigned ShortEntryWidth = 2 * NumNetPorts;

  // Result of route compute, kept per buffered packet
  typedef struct packed {
    port_mask_t ports;
    port_mask_t down;
    lane_e      lane;
    logic         discard;
    logic         eject;
    eject_cause_e eject_cause;
    logic         to_local;
    logic         stamp;
    logic         bound;
    logic         bank;
    epoch_t       epoch;
  } kz_route_t;

  // Shared lookup pipeline
  typedef enum logic [1:0] {
    LookupDetour  = 2'd0,
    LookupEscape  = 2'd1,
    LookupRecover = 2'd2
  } lookup_kind_e;

  typedef struct packed {
    logic         valid;
    lookup_kind_e kind;
    lane_e        lane;
    node_t        dest;
    logic         phase;
    logic         bound;
    logic         bank;
    epoch_t       epoch;
  } kz_lookup_req_t;

  typedef struct packed {
    logic      valid;
    lane_e     lane;
    logic      parked;
    kz_route_t route;
  } kz_lookup_rsp_t;

  // Input VC toward the allocator
  typedef struct packed {
    logic      valid;
    logic      head;
    logic      tail;
    logic      routed;
    kz_route_t route;
  } kz_vc_front_t;

  // Output port credit view, per lane
  localparam int unsigned CreditWidth = 5;

  typedef struct packed {
    logic [NumLanes-1:0][CreditWidth-1:0] count;
  } kz_credit_state_t;

  // Registered switch grant, one per output port
  typedef struct packed {
    logic         valid;
    port_index_t  in_port;
    lane_e        lane;
    logic         set_phase;
    logic         stamp;
    epoch_t       epoch;
    logic         eject;
    eject_cause_e eject_cause;
    logic         drain;
    logic         bound;
    logic         bank;
  } kz_xbar_sel_t;

  // Register access toward the reconfiguration controller
  typedef enum logic [2:0] {
    CfgBankCmd     = 3'd0,
    CfgTableWrite  = 3'd1,
    CfgTableRead   = 3'd2,
    CfgBitmapWrite = 3'd3,
    CfgBitmapRead  = 3'd4
  } cfg_op_e;

  typedef enum logic [1:0] {
    BankCmdNone   = 2'd0,
    BankCmdArm    = 2'd1,
    BankCmdCommit = 2'd2,
    BankCmdRetire = 2'd3
  } bank_cmd_e;

  typedef struct packed {
    logic                    valid;
    cfg_op_e                 op;
    logic                    bank;
    logic [NodeWidth-1:0]    index;
    logic [ApbDataWidth-1:0] data;
  } kz_cfg_req_t;

  typedef struct packed {
    logic                    done;
    logic                    error;
    logic [ApbDataWidth-1:0] data;
  } kz_cfg_rsp_t;

  // Counted events, one pulse per cause and cycle. In the input ports eject
  // is an ejection for a lost escape path.
  typedef struct packed {
    logic dead_dest;
    logic link_error;
    logic recover_blocked;
    logic recover_hops;
    logic eject;
    logic eject_timeout;
    logic truncate;
  } kz_port_events_t;

  typedef struct packed {
    logic drain_packet;
    logic drain_flit;
  } kz_out_events_t;

  typedef struct packed {
    logic bad_inject;
    logic dead_dest;
    logic poison_drop;
    logic reinject;
  } kz_local_events_t;

  typedef struct packed {
    logic arrival;
    logic sent;
    logic report;
  } kz_mbox_events_t;

  // Resident count changes of the two banks from one input or output port
  typedef struct packed {
    logic [NumBanks-1:0][DeltaWidth-1:0] inc;
    logic [NumBanks-1:0][DeltaWidth-1:0] dec;
  } kz_resident_delta_t;

  // Drain-check view of one bank, read in one register access
  typedef struct packed {
    logic [BankEventWidth-1:0] events;
    logic [ResidentWidth-1:0]  resident;
  } kz_drain_status_t;

  // Mailbox commands from the registers, one-cycle pulses with their fields
  typedef struct packed {
    logic                    send;
    logic                    neighbour;
    port_index_t             port;
    node_t                   dest;
    logic [PayloadWidth-1:0] payload;
    logic                    pop;
  } kz_mbox_cmd_t;

  typedef struct packed {
    logic                 tx_busy;
    logic [3:0]           rx_count;
    logic                 rx_valid;
    logic [DataWidth-1:0] rx_data;
  } kz_mbox_status_t;

  // Register map, byte addresses
  localparam logic [ApbAddrWidth-1:0] RegId          = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl        = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegNode        = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegRadix       = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegThreshold   = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegHopBudget   = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegThrottleGap = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegFaultReport = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegBankCmd     = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegBankStatus  = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegDrain0      = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegDrain1      = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegTableAddr   = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegTableData   = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegBitmapAddr  = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegBitmapData  = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegLinkStatus  = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegMboxTxData0 = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegMboxTxData1 = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegMboxTxData2 = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegMboxTxCmd   = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] RegMboxStatus  = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegMboxRxData0 = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegMboxRxData1 = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegMboxRxData2 = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] RegMboxRxData3 = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegMboxRxPop   = 12'h074;
  localparam logic [ApbAddrWidth-1:0] RegCntDeadDest = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegCntBadInj   = 12'h084;
  localparam logic [ApbAddrWidth-1:0] RegCntPoison   = 12'h088;
  localparam logic [ApbAddrWidth-1:0] RegCntRecBlock = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] RegCntRecHops  = 12'h090;
  localparam logic [ApbAddrWidth-1:0] RegCntEject    = 12'h094;
  localparam logic [ApbAddrWidth-1:0] RegCntLinkErr  = 12'h098;
  localparam logic [ApbAddrWidth-1:0] RegCntTruncate = 12'h09C;
  localparam logic [ApbAddrWidth-1:0] RegCntDrain    = 12'h0A0;
  localparam logic [ApbAddrWidth-1:0] RegCntDrainFlit = 12'h0A4;
  localparam logic [ApbAddrWidth-1:0] RegCntTimeout  = 12'h0A8;
  localparam logic [ApbAddrWidth-1:0] RegCntReinject = 12'h0AC;
  localparam logic [ApbAddrWidth-1:0] RegCntMailbox  = 12'h0B0;
  localparam logic [ApbAddrWidth-1:0] RegEventStatus = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] RegEventData   = 12'h0C4;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus   = 12'h0D0;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable   = 12'h0D4;

  // Event FIFO entry types
  typedef enum logic [3:0] {
    EventNone       = 4'd0,
    EventLinkDown   = 4'd1,
    EventLinkUp     = 4'd2,
    EventDeadDest   = 4'd3,
    EventTruncate   = 4'd4,
    EventDrain      = 4'd5,
    EventBadInject  = 4'd6,
    EventPoison     = 4'd7,
    EventRecover    = 4'd8,
    EventEject      = 4'd9,
    EventMailbox    = 4'd10,
    EventCmdError   = 4'd11,
    EventLinkError  = 4'd12
  } event_e;

  // Interrupt causes, bit positions of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IrqEvent = 0;
  localparam int unsigned IrqMailbox = 1;
  localparam int unsigned IrqError = 2;
  localparam int unsigned NumIrq = 3;

  // Control message payload kinds, in the low payload bits of a fault report
  localparam logic [3:0] ReportLinkDown = 4'h1;
  localparam logic [3:0] ReportLinkUp = 4'h2;

  localparam logic [ApbDataWidth-1:0] KzIdValue = 32'h4B5A_0100;

  // Helpers. Each takes a whole word or struct and uses part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic kz_header_t header_of(input logic [DataWidth-1:0] data);
    return kz_header_t'(data[HeaderWidth-1:0]);
  endfunction

  function automatic int unsigned entry_width(input kz_cfg_t cfg);
    return cfg.DetourTable ? FullEntryWidth : ShortEntryWidth;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
