// APB4 master of one engine

class kz_ar_tb_apb;
  virtual kz_ar_tb_node_if vif;
  int index;
  semaphore lock;
  int unsigned wait_limit = 200;
  int unsigned last_access = 0;

  function new(virtual kz_ar_tb_node_if vif, int index);
    this.vif = vif;
    this.index = index;
    lock = new(1);
  endfunction

  // One transfer from the next clock edge. A transfer waits for the end of a reset, and one
  // cut by a reset starts again once the reset ends.
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    bit cut;
    lock.get(1);
    do begin
      cut = 0;
      @(posedge vif.clk_i);
      while (vif.rst_n !== 1'b1) @(posedge vif.clk_i);
      drive_setup(write, addr, wdata);
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      finish_access(addr, cut, rdata, slverr);
    end while (cut);
    lock.put(1);
  endtask

  function void drive_setup(bit write, bit [11:0] addr, bit [31:0] wdata);
    kz_apb_req_t req;
    req = '0;
    req.psel = 1'b1;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = wdata;
    req.pstrb = write ? 4'hF : 4'h0;
    vif.apb_req <= req;
  endfunction

  // The register block has no wait states, so a low PREADY in the access phase is an error
  task finish_access(bit [11:0] addr, output bit cut, output bit [31:0] rdata, output bit slverr);
    int unsigned waited = 0;
    cut = 0;
    rdata = '0;
    slverr = 0;
    forever begin
      @(posedge vif.clk_i);
      if (vif.rst_n !== 1'b1) begin
        cut = 1;
        break;
      end
      if (vif.apb_rsp.pready === 1'b1) break;
      if (waited == 0) tb_error($sformatf("apb %0d: wait state at %03h", index, addr));
      waited++;
      if (waited == wait_limit) begin
        tb_error($sformatf("apb %0d: no PREADY in %0d cycles at %03h", index, wait_limit, addr));
        break;
      end
    end
    last_access = now();
    if (!cut) begin
      rdata = vif.apb_rsp.prdata;
      slverr = vif.apb_rsp.pslverr === 1'b1;
      if ($isunknown(vif.apb_rsp.prdata) && !vif.apb_req.pwrite)
        tb_error($sformatf("apb %0d: read data unknown at %03h", index, addr));
    end
    vif.apb_req <= '0;
  endtask

  // Release the reset at the next edge and start a transfer in the same edge, so that its
  // setup phase is the first cycle out of reset
  task transfer_at_release(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                           output bit slverr);
    bit cut;
    lock.get(1);
    @(posedge vif.clk_i);
    vif.rst_n <= 1'b1;
    drive_setup(write, addr, wdata);
    @(posedge vif.clk_i);
    vif.apb_req.penable <= 1'b1;
    finish_access(addr, cut, rdata, slverr);
    if (cut) tb_error($sformatf("apb %0d: first transfer after reset cut", index));
    lock.put(1);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    transfer(1'b0, addr, '0, data, slverr);
    if (slverr) tb_error($sformatf("apb %0d: PSLVERR on read of %03h", index, addr));
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit slverr;
    transfer(1'b1, addr, data, unused, slverr);
    if (slverr) tb_error($sformatf("apb %0d: PSLVERR on write of %08h to %03h", index, data, addr));
  endtask
endclass
