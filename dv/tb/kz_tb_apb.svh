// APB4 master of one router

class kz_tb_apb extends kz_apb_port;
  virtual kz_tb_node_if vif;
  int node;
  semaphore lock;
  time last_end = -1;
  int unsigned wait_limit = 2000;

  // Routers that accepted a commit since their last reset, by node
  static bit committed[int];

  // Mailbox payload as written and received flit as read, for the scoreboard
  bit [79:0]  tx_payload;
  bit [127:0] rx_flit;

  function new(virtual kz_tb_node_if vif, int node);
    this.vif = vif;
    this.node = node;
    lock = new(1);
  endfunction

  // Back-to-back transfers keep PSEL high and go straight to the next setup phase. A
  // transfer waits for the end of a router reset, and one cut by a reset starts again.
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int unsigned waited = 0;
    bit cut;
    kz_pkg::kz_apb_req_t req;
    lock.get(1);
    if (last_end != $time) @(posedge vif.clk_i);
    do begin
      cut = 0;
      while (vif.rst_n !== 1'b1) @(posedge vif.clk_i);
      req = '0;
      req.psel = 1'b1;
      req.pwrite = write;
      req.paddr = addr;
      req.pwdata = wdata;
      req.pstrb = write ? 4'hF : 4'h0;
      vif.apb_req <= req;
      @(posedge vif.clk_i);
      req.penable = 1'b1;
      vif.apb_req <= req;
      forever begin
        @(posedge vif.clk_i);
        if (vif.rst_n !== 1'b1) begin
          cut = 1;
          vif.apb_req <= '0;
          break;
        end
        if (vif.apb_rsp.pready === 1'b1) break;
        waited++;
        if (waited == wait_limit) begin
          kz_tb_pkg::tb_error($sformatf("apb: node %03h gave no PREADY in %0d cycles at %03h", node,
                                        wait_limit, addr));
          break;
        end
      end
    end while (cut);
    rdata = vif.apb_rsp.prdata;
    slverr = vif.apb_rsp.pslverr === 1'b1;
    if (write && addr == kz_pkg::RegBankCmd && wdata[1:0] == 2'(kz_pkg::BankCmdCommit) && !slverr)
      committed[node] = 1;
    if (kz_tb_pkg::coverage != null) kz_tb_pkg::coverage.apb_access(node, write, addr, write ? wdata : rdata, slverr);
    if (!slverr) snoop(write, addr, write ? wdata : rdata);
    vif.apb_req <= '0;
    last_end = $time;
    lock.put(1);
  endtask

  // Bank commands, mailbox sends and mailbox pops that the router accepted
  function void snoop(bit write, bit [11:0] addr, bit [31:0] data);
    kz_tb_scoreboard sb = kz_tb_pkg::scoreboard;
    int unsigned cycle = kz_tb_pkg::net_vif.cycle;
    if (write) begin
      case (addr)
        kz_pkg::RegMboxTxData0: tx_payload[31:0] = data;
        kz_pkg::RegMboxTxData1: tx_payload[63:32] = data;
        kz_pkg::RegMboxTxData2: tx_payload[79:64] = data[15:0];
        kz_pkg::RegMboxTxCmd: if (sb != null) sb.on_mailbox_send(node, tx_payload, data, cycle);
        kz_pkg::RegMboxRxPop: if (sb != null) sb.on_mailbox(sb.index_of[node], rx_flit, cycle);
        kz_pkg::RegBankCmd: if (sb != null) sb.on_bank_command(node, data, cycle);
        kz_pkg::RegTableAddr, kz_pkg::RegTableData: if (sb != null) sb.on_table_write(node, addr, data);
        default: ;
      endcase
    end else begin
      case (addr)
        kz_pkg::RegMboxRxData0: rx_flit[31:0] = data;
        kz_pkg::RegMboxRxData1: rx_flit[63:32] = data;
        kz_pkg::RegMboxRxData2: rx_flit[95:64] = data;
        kz_pkg::RegMboxRxData3: rx_flit[127:96] = data;
        default: ;
      endcase
    end
  endfunction

  virtual task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  virtual task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

  virtual function int unsigned now();
    return kz_tb_pkg::net_vif.cycle;
  endfunction

  virtual task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk_i);
  endtask

  virtual task wait_irq(int unsigned limit, output bit seen);
    int unsigned waited = 0;
    seen = 0;
    while (waited < limit) begin
      @(posedge vif.clk_i);
      waited++;
      if (vif.irq === 1'b1 && vif.rst_n === 1'b1) begin
        seen = 1;
        return;
      end
    end
  endtask

  virtual function bit in_reset();
    return vif.rst_n !== 1'b1;
  endfunction

  task read_checked(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) kz_tb_pkg::tb_error($sformatf("apb: node %03h PSLVERR on read of %03h", node, addr));
  endtask

  task write_checked(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr)
      kz_tb_pkg::tb_error($sformatf("apb: node %03h PSLVERR on write of %08h to %03h", node, data,
                                    addr));
  endtask
endclass
