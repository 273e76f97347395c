// Cover points of the network testbench, sampled from what the agents and the scoreboard see

// Drop causes of cg_drop
typedef enum int {
  CoverDrain,
  CoverDrainHeadInRegister,
  CoverLostPath,
  CoverTimeout,
  CoverDeadAtIngress,
  CoverDeadInNetwork
} kz_tb_cover_cause_e;

class kz_tb_coverage;
  // A head at a router's input pins meets a bank access when it is this close to the cycle in
  // which the bank logic takes the access. The register agent reports an access after its last
  // clock edge, about two cycles after that.
  localparam int Window = 4;
  localparam int AccessLag = 2;

  // Bin bounds must be plain constants in Verilator, not fields of the configuration struct
  localparam int MailboxDepth = kz_pkg::KzDefaultCfg.MailboxDepth;
  localparam int EventDepth = kz_pkg::KzDefaultCfg.EventDepth;

  // Register accesses that touch a bank
  localparam int AccessTableWrite = 0;
  localparam int AccessArm = 1;
  localparam int AccessCommit = 2;
  localparam int AccessRetire = 3;
  localparam int AccessRefused = 4;

  // What the head was, against the bank the access names
  localparam int HeadOfBank = 0;
  localparam int HeadOfOther = 1;
  localparam int HeadAdaptive = 2;

  // Control flits as they leave a mailbox
  localparam int ControlDelivered = 0;
  localparam int ControlForwardHop = 1;
  localparam int ControlNeighbour = 2;
  localparam int ControlReportDown = 3;
  localparam int ControlReportUp = 4;
  localparam int ControlLostPath = 5;
  localparam int ControlTimeout = 6;

  // First beats and mailbox sends, inside and outside an epoch change
  localparam int InjectNew = 0;
  localparam int InjectReinjected = 1;
  localparam int InjectNewInChange = 2;
  localparam int InjectNewHeldInChange = 3;
  localparam int InjectReinjectedInChange = 4;
  localparam int InjectMailboxInChange = 5;

  // Router state the agents learn from the register accesses
  bit          enabled[int];
  int          table_bank[int];

  // Recent heads and bank accesses per router, for the meeting points
  int unsigned head_cycle[int][$];
  int          head_lane[int][$];
  int          head_epoch[int][$];
  int unsigned access_cycle[int][$];
  int          access_kind[int][$];
  int          access_epoch[int][$];

  // Cycles the first beat on ingress has waited for TREADY
  int unsigned first_wait[int];

  covergroup cg_cut with function sample(int lane, int position);
    cp_lane: coverpoint lane {
      bins adaptive = {0};
      bins escape = {1};
      bins control = {2};
    }
    cp_position: coverpoint position {
      bins head = {0};
      bins body = {1};
      bins tail = {2};
    }
    x_lane_position: cross cp_lane, cp_position;
  endgroup

  covergroup cg_drop with function sample(int cause, int lane);
    cp_cause: coverpoint cause {
      bins drain = {CoverDrain};
      bins drain_head_in_register = {CoverDrainHeadInRegister};
      bins lost_path = {CoverLostPath};
      bins timeout = {CoverTimeout};
      bins dead_at_ingress = {CoverDeadAtIngress};
      bins dead_in_network = {CoverDeadInNetwork};
    }
    cp_lane: coverpoint lane {
      bins adaptive = {0};
      bins escape = {1};
      bins control = {2};
    }
    x_cause_lane: cross cp_cause, cp_lane;
  endgroup

  covergroup cg_bank_command with function sample(int command, int state, bit refused,
                                                  bit enable, int retire_draining);
    cp_command: coverpoint command {
      bins none = {0};
      bins arm = {1};
      bins commit = {2};
      bins retire = {3};
    }
    cp_state: coverpoint state {
      bins free = {0};
      bins loaded = {1};
      bins current = {2};
      bins draining = {3};
    }
    cp_result: coverpoint refused {
      bins accepted = {0};
      bins refused = {1};
    }
    cp_enable: coverpoint enable {
      bins disabled = {0};
      bins enabled = {1};
    }
    // Retire of a draining bank: 1 accepted, 2 refused for its count
    cp_retire_draining: coverpoint retire_draining {
      bins accepted = {1};
      bins refused = {2};
    }
    x_command_state: cross cp_command, cp_state;
    x_command_result: cross cp_command, cp_result;
    x_command_enable: cross cp_command, cp_enable;
  endgroup

  covergroup cg_table_write with function sample(int state, bit refused);
    cp_state: coverpoint state {
      bins free = {0};
      bins loaded = {1};
      bins current = {2};
      bins draining = {3};
    }
    cp_result: coverpoint refused {
      bins accepted = {0};
      bins refused = {1};
    }
  endgroup

  covergroup cg_access_meets_head with function sample(int access, int head);
    cp_access: coverpoint access {
      bins table_write = {AccessTableWrite};
      bins arm = {AccessArm};
      bins commit = {AccessCommit};
      bins retire = {AccessRetire};
      bins refused = {AccessRefused};
    }
    cp_head: coverpoint head {
      bins of_bank = {HeadOfBank};
      bins of_other_epoch = {HeadOfOther};
      bins adaptive = {HeadAdaptive};
    }
    x_access_head: cross cp_access, cp_head;
  endgroup

  covergroup cg_recovery with function sample(int kind);
    cp_kind: coverpoint kind {
      bins threshold = {0};
      bins hop_budget = {1};
    }
  endgroup

  covergroup cg_control with function sample(int kind, bit relay);
    cp_kind: coverpoint kind {
      bins delivered = {ControlDelivered};
      bins forward_hop = {ControlForwardHop};
      bins neighbour = {ControlNeighbour};
      bins report_down = {ControlReportDown};
      bins report_up = {ControlReportUp};
      bins lost_path = {ControlLostPath};
      bins timeout = {ControlTimeout};
    }
    cp_build: coverpoint relay {
      bins norelay = {0};
      bins relay = {1};
    }
    x_kind_build: cross cp_kind, cp_build;
  endgroup

  covergroup cg_mailbox with function sample(int fill, int tx);
    cp_fill: coverpoint fill {
      bins empty = {0};
      bins partial = {[1:MailboxDepth-1]};
      bins full = {MailboxDepth};
    }
    // MBOX_TX_CMD and MBOX_RX_POP writes: 1 send, 2 send refused, 3 pop refused
    cp_access: coverpoint tx {
      bins send = {1};
      bins send_refused = {2};
      bins pop_refused = {3};
    }
  endgroup

  covergroup cg_events with function sample(int fill, bit overflow, int kind);
    cp_fill: coverpoint fill {
      bins empty = {0};
      bins partial = {[1:EventDepth-1]};
      bins full = {EventDepth};
    }
    cp_overflow: coverpoint overflow {
      bins set = {1};
    }
    cp_type: coverpoint kind {
      bins link_down = {kz_pkg::EventLinkDown};
      bins link_up = {kz_pkg::EventLinkUp};
      bins dead_dest = {kz_pkg::EventDeadDest};
      bins truncate = {kz_pkg::EventTruncate};
      bins drain = {kz_pkg::EventDrain};
      bins bad_inject = {kz_pkg::EventBadInject};
      bins poison = {kz_pkg::EventPoison};
      bins recover = {kz_pkg::EventRecover};
      bins eject = {kz_pkg::EventEject};
      bins mailbox = {kz_pkg::EventMailbox};
      bins command_error = {kz_pkg::EventCmdError};
      bins link_error = {kz_pkg::EventLinkError};
    }
  endgroup

  covergroup cg_injection with function sample(int kind);
    cp_kind: coverpoint kind {
      bins new_packet = {InjectNew};
      bins reinjected = {InjectReinjected};
      bins new_in_change = {InjectNewInChange};
      bins new_held_in_change = {InjectNewHeldInChange};
      bins reinjected_in_change = {InjectReinjectedInChange};
      bins mailbox_in_change = {InjectMailboxInChange};
    }
  endgroup

  function new();
    cg_cut = new();
    cg_drop = new();
    cg_bank_command = new();
    cg_table_write = new();
    cg_access_meets_head = new();
    cg_recovery = new();
    cg_control = new();
    cg_mailbox = new();
    cg_events = new();
    cg_injection = new();
  endfunction

  function int unsigned now();
    return kz_tb_pkg::net_vif.cycle;
  endfunction

  function int bank_state(int node, int bank);
    kz_tb_scoreboard sb = kz_tb_pkg::scoreboard;
    if (sb == null || !sb.bank_state.exists(node)) return int'(kz_pkg::BankFree);
    return sb.bank_state[node][bank];
  endfunction

  function int bank_epoch(int node, int bank);
    kz_tb_scoreboard sb = kz_tb_pkg::scoreboard;
    if (sb == null || !sb.bank_epoch.exists(node)) return 0;
    return sb.bank_epoch[node][bank];
  endfunction

  function bit changing(int node);
    return kz_tb_pkg::scoreboard != null && kz_tb_pkg::scoreboard.changing(node);
  endfunction

  function int loaded_bank(int node);
    for (int bank = 0; bank < 2; bank++)
      if (bank_state(node, bank) == int'(kz_pkg::BankLoaded)) return bank;
    return -1;
  endfunction

  // Register accesses, before the scoreboard learns of them
  function void apb_access(int node, bit write, bit [11:0] addr, bit [31:0] data, bit refused);
    if (!write) begin
      apb_read(node, addr, data, refused);
      return;
    end
    case (addr)
      kz_pkg::RegCtrl: if (!refused) enabled[node] = data[0];
      kz_pkg::RegTableAddr: if (!refused) table_bank[node] = int'(data[16]);
      kz_pkg::RegTableData: begin
        int bank = table_bank.exists(node) ? table_bank[node] : 0;
        cg_table_write.sample(bank_state(node, bank), refused);
        add_access(node, refused ? AccessRefused : AccessTableWrite, bank_epoch(node, bank));
      end
      kz_pkg::RegBankCmd: bank_command(node, data, refused);
      kz_pkg::RegMboxTxCmd: begin
        cg_mailbox.sample(-1, refused ? 2 : 1);
        if (!refused && changing(node)) cg_injection.sample(InjectMailboxInChange);
      end
      kz_pkg::RegMboxRxPop: if (refused) cg_mailbox.sample(-1, 3);
      default: ;
    endcase
  endfunction

  function void bank_command(int node, bit [31:0] data, bit refused);
    int command = int'(data[1:0]);
    int bank = int'(data[4]);
    int state = bank_state(node, bank);
    int retire_draining = 0;
    int named = bank;
    if (command == int'(kz_pkg::BankCmdRetire) && state == int'(kz_pkg::BankDraining))
      retire_draining = refused ? 2 : 1;
    cg_bank_command.sample(command, state, refused, enabled.exists(node) && enabled[node],
                           retire_draining);

    // A commit acts on the loaded bank whatever the bank field says, unless both are loaded
    if (command == int'(kz_pkg::BankCmdCommit) && loaded_bank(node) >= 0 &&
        state != int'(kz_pkg::BankLoaded))
      named = loaded_bank(node);
    if (command == int'(kz_pkg::BankCmdArm))
      add_access(node, refused ? AccessRefused : AccessArm, int'(data[11:8]));
    else if (command == int'(kz_pkg::BankCmdNone) || refused)
      add_access(node, AccessRefused, bank_epoch(node, named));
    else
      add_access(node, command, bank_epoch(node, named));
  endfunction

  function void apb_read(int node, bit [11:0] addr, bit [31:0] data, bit refused);
    if (refused) return;
    case (addr)
      kz_pkg::RegCntRecBlock: if (data != 0) cg_recovery.sample(0);
      kz_pkg::RegCntRecHops: if (data != 0) cg_recovery.sample(1);
      kz_pkg::RegMboxStatus: cg_mailbox.sample(int'(data[11:8]), 0);
      kz_pkg::RegEventStatus: cg_events.sample(int'(data[4:0]), data[8], -1);
      kz_pkg::RegEventData: if (data != 0) cg_events.sample(-1, 1'b0, int'(data[3:0]));
      default: ;
    endcase
  endfunction

  // Meetings of heads and bank accesses at one router, each pair sampled once by the later one
  function void add_access(int node, int kind, int epoch);
    int unsigned taken = now() - AccessLag;
    forget(node);
    if (head_cycle.exists(node))
      for (int k = 0; k < head_cycle[node].size(); k++)
        if (head_cycle[node][k] + Window >= taken)
          cg_access_meets_head.sample(kind, relation(head_lane[node][k], head_epoch[node][k], epoch));
    access_cycle[node].push_back(taken);
    access_kind[node].push_back(kind);
    access_epoch[node].push_back(epoch);
  endfunction

  function void add_head(int node, int lane, int epoch);
    int unsigned cycle = now();
    forget(node);
    if (access_cycle.exists(node))
      for (int k = 0; k < access_cycle[node].size(); k++)
        if (access_cycle[node][k] + Window >= cycle)
          cg_access_meets_head.sample(access_kind[node][k],
                                      relation(lane, epoch, access_epoch[node][k]));
    head_cycle[node].push_back(cycle);
    head_lane[node].push_back(lane);
    head_epoch[node].push_back(epoch);
  endfunction

  function int relation(int lane, int head_epoch, int bank_epoch);
    if (lane == int'(kz_pkg::LaneAdaptive)) return HeadAdaptive;
    return head_epoch == bank_epoch ? HeadOfBank : HeadOfOther;
  endfunction

  function void forget(int node);
    int unsigned cycle = now();
    while (head_cycle.exists(node) && head_cycle[node].size() > 0 &&
           head_cycle[node][0] + 2 * Window + AccessLag < cycle) begin
      void'(head_cycle[node].pop_front());
      void'(head_lane[node].pop_front());
      void'(head_epoch[node].pop_front());
    end
    while (access_cycle.exists(node) && access_cycle[node].size() > 0 &&
           access_cycle[node][0] + 2 * Window + AccessLag < cycle) begin
      void'(access_cycle[node].pop_front());
      void'(access_kind[node].pop_front());
      void'(access_epoch[node].pop_front());
    end
  endfunction

  // Heads at a router's input pins, from a link
  function void link_head(int node, kz_pkg::kz_flit_t flit);
    kz_pkg::kz_header_t header = kz_pkg::header_of(flit.data);
    add_head(node, int'(flit.lane), int'(header.epoch));
  endfunction

  // Ingress, once per cycle before the agent moves on: the beat shown last cycle and TREADY
  function void ingress_cycle(int node, bit in_reset, bit shown, bit first, bit reinject,
                              bit ready);
    bit change = changing(node);
    if (in_reset) enabled[node] = 0;
    if (in_reset || !shown || !first) begin
      first_wait[node] = 0;
      return;
    end
    if (!ready) begin
      if (change && !reinject) first_wait[node] = first_wait.exists(node) ? first_wait[node] + 1 : 1;
      return;
    end
    add_head(node, int'(kz_pkg::LaneAdaptive), 0);
    if (reinject) cg_injection.sample(change ? InjectReinjectedInChange : InjectReinjected);
    else if (!change) cg_injection.sample(InjectNew);
    else if (first_wait.exists(node) && first_wait[node] > 0) cg_injection.sample(InjectNewHeldInChange);
    else cg_injection.sample(InjectNewInChange);
    first_wait[node] = 0;
  endfunction

  // A link drop cut a packet: the first flit it lost is its head, a body flit or its tail
  function void cut(int lane, int beat, int length);
    cg_cut.sample(lane, beat == 0 ? 0 : beat == length - 1 ? 2 : 1);
  endfunction

  // A head on the sender's pins in the cycle its link fell never entered the link, and the
  // rest of its packet is drained behind it
  function void head_at_drop(int lane);
    cg_cut.sample(lane, 0);
    drop(CoverDrainHeadInRegister, lane);
  endfunction

  function void drop(kz_tb_cover_cause_e cause, int lane);
    cg_drop.sample(int'(cause), lane);
  endfunction

  // A control flit read from a mailbox, with what the scoreboard knows of its message
  function void control(bit [127:0] data, bit at_dest, bit neighbour, bit report);
    kz_pkg::kz_header_t header = kz_pkg::header_of(data);
    bit relay = kz_pkg::KzDefaultCfg.ControlRelay;
    int kind;
    case (header.eject_cause)
      kz_pkg::EjectLostPath: kind = ControlLostPath;
      kz_pkg::EjectTimeout: kind = ControlTimeout;
      default: begin
        if (report) kind = data[51:48] == kz_pkg::ReportLinkDown ? ControlReportDown : ControlReportUp;
        else if (neighbour) kind = ControlNeighbour;
        else if (at_dest) kind = ControlDelivered;
        else kind = ControlForwardHop;
      end
    endcase
    cg_control.sample(kind, relay);
    if (header.eject_cause == kz_pkg::EjectLostPath) drop(CoverLostPath, int'(kz_pkg::LaneControl));
    if (header.eject_cause == kz_pkg::EjectTimeout) drop(CoverTimeout, int'(kz_pkg::LaneControl));
  endfunction
endclass

// Made by the environment; the hooks skip it while it is null
kz_tb_coverage coverage;

// An object made in a process draws on that process's random state. The state is put back
// so that every test keeps the random stream it had without the cover points.
function automatic void make_coverage();
  process self = process::self();
  string state = self.get_randstate();
  coverage = new();
  self.set_randstate(state);
endfunction
