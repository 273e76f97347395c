// Register-level firmware of one engine

class kz_ar_tb_firmware;
  typedef struct {
    bit          enabled;
    bit          halted;
    bit          running;
    int unsigned phase;
    int unsigned step;
    int unsigned queued;
    int unsigned records;
    int unsigned coll;
  } status_t;

  typedef struct {
    bit          valid;
    int unsigned coll;
    int unsigned phase;
    int unsigned step;
    cause_e      cause;
    cause_e      remote;
    int unsigned peer;
    int unsigned origin;
  } error_info_t;

  kz_ar_tb_apb apb;
  int index;
  bit enabled = 0;

  function new(kz_ar_tb_apb apb, int index);
    this.apb = apb;
    this.index = index;
  endfunction

  task write(bit [11:0] addr, bit [31:0] data);
    apb.write(addr, data);
    if (addr == RegRetxTime) retx_setting[index] = data[19:0] < 64 ? 64 : data[19:0];
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  // A write that the specification refuses, with its PSLVERR
  task try_write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0] unused;
    apb.transfer(1'b1, addr, data, unused, slverr);
  endtask

  // Control
  task set_enable(bit on);
    enabled = on;
    write(RegCtrl, {29'b0, 2'b00, on});
  endtask

  task abort();
    write(RegCtrl, {29'b0, 2'b01, enabled});
  endtask

  task halt_clear();
    write(RegCtrl, {29'b0, 2'b10, enabled});
  endtask

  // Communicator
  task set_node(int unsigned node);
    write(RegNode, node);
  endtask

  task set_comm(int unsigned kx, int unsigned ky, int unsigned kz, int unsigned rx, int unsigned ry,
                int unsigned rz);
    bit [31:0] value = '0;
    value[4:0] = kx;
    value[9:5] = ky;
    value[14:10] = kz;
    value[19:16] = rx;
    value[23:20] = ry;
    value[27:24] = rz;
    write(RegComm, value);
  endtask

  task set_neighbours(int dim, int unsigned succ, int unsigned pred);
    bit [31:0] value = '0;
    value[11:0] = succ;
    value[27:16] = pred;
    write(RegNbrX + 4 * dim, value);
  endtask

  task set_coll_start(int unsigned coll);
    write(RegCollStart, coll);
  endtask

  task set_times(int unsigned retx_time, int unsigned retry_limit, int unsigned recv_timeout,
                 int unsigned ack_coalesce);
    write(RegRetxTime, retx_time);
    write(RegRetryLimit, retry_limit);
    write(RegRecvTimeout, recv_timeout);
    write(RegAckCoalesce, ack_coalesce);
  endtask

  // Descriptor staging and doorbell. Returns PSLVERR of the doorbell, which refuses a
  // descriptor while halted or with the queue full.
  task post(bit [47:0] src, bit [47:0] dst, int unsigned count, dtype_e dtype, op_e op, bit [7:0] tag,
            output bit refused, output int unsigned rung_at);
    bit [31:0] unused;
    write(RegDescSrcLo, src[31:0]);
    write(RegDescSrcHi, {16'b0, src[47:32]});
    write(RegDescDstLo, dst[31:0]);
    write(RegDescDstHi, {16'b0, dst[47:32]});
    write(RegDescCount, count);
    write(RegDescCtrl, {16'b0, tag, 4'b0, 2'(op), 2'(dtype)});
    apb.transfer(1'b1, RegDoorbell, 32'h1, unused, refused);
    rung_at = apb.last_access;
  endtask

  // Completion FIFO, one record a read
  task pop_completion(output bit valid, output kz_ar_compl_t record);
    bit [31:0] value;
    read(RegCompl, value);
    valid = value[0];
    record.cause = cause_e'(value[7:4]);
    record.tag = value[15:8];
    record.coll = value[31:16];
  endtask

  task read_status(output status_t status);
    bit [31:0] value;
    read(RegStatus, value);
    status.enabled = value[0];
    status.halted = value[1];
    status.running = value[2];
    status.phase = value[5:3];
    status.step = value[9:6];
    status.queued = value[12:10];
    status.records = value[15:13];
    status.coll = value[31:16];
  endtask

  task read_error(output error_info_t info);
    bit [31:0] value;
    read(RegErrInfo, value);
    info.coll = value[15:0];
    info.phase = value[18:16];
    info.step = value[22:19];
    info.cause = cause_e'(value[26:23]);
    info.remote = cause_e'(value[30:27]);
    info.valid = value[31];
    read(RegErrPeer, value);
    info.peer = value[11:0];
    info.origin = value[27:16];
  endtask

  task read_counter(int counter, output int unsigned value);
    bit [31:0] data;
    read(RegCntBase + 4 * counter, data);
    value = data;
  endtask

  task clear_counter(int counter);
    write(RegCntBase + 4 * counter, 32'h0);
  endtask
endclass
