// All-reduce engine testbench classes

package kz_ar_tb_pkg;

  import kz_pkg::*;
  import kz_ar_pkg::*;
  import kz_ar_ref_pkg::*;

  localparam int unsigned MaxEngines = 16;

  // Registers
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegNode = 12'h00C;
  localparam bit [11:0] RegComm = 12'h010;
  localparam bit [11:0] RegNbrX = 12'h014;
  localparam bit [11:0] RegNbrY = 12'h018;
  localparam bit [11:0] RegNbrZ = 12'h01C;
  localparam bit [11:0] RegCollStart = 12'h020;
  localparam bit [11:0] RegRetxTime = 12'h024;
  localparam bit [11:0] RegRetryLimit = 12'h028;
  localparam bit [11:0] RegRecvTimeout = 12'h02C;
  localparam bit [11:0] RegAckCoalesce = 12'h030;
  localparam bit [11:0] RegDescSrcLo = 12'h040;
  localparam bit [11:0] RegDescSrcHi = 12'h044;
  localparam bit [11:0] RegDescDstLo = 12'h048;
  localparam bit [11:0] RegDescDstHi = 12'h04C;
  localparam bit [11:0] RegDescCount = 12'h050;
  localparam bit [11:0] RegDescCtrl = 12'h054;
  localparam bit [11:0] RegDoorbell = 12'h058;
  localparam bit [11:0] RegCompl = 12'h060;
  localparam bit [11:0] RegErrInfo = 12'h070;
  localparam bit [11:0] RegErrPeer = 12'h074;
  localparam bit [11:0] RegIrqStatus = 12'h080;
  localparam bit [11:0] RegIrqEnable = 12'h084;
  localparam bit [11:0] RegCntBase = 12'h100;

  localparam bit [31:0] IdValue = 32'h4B5A4152;

  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqHalted = 1;
  localparam int unsigned IrqAbort = 2;

  // Register defaults
  localparam int unsigned DefaultRetxTime = 2048;
  localparam int unsigned DefaultRetryLimit = 4;
  localparam int unsigned DefaultRecvTimeout = 4096;
  localparam int unsigned DefaultAckCoalesce = 8;

  // Causes as a mask, for completions that may end more than one way
  function automatic int unsigned cause_bit(cause_e cause);
    return 1 << int'(cause);
  endfunction

  localparam int unsigned AnyFailure = (1 << 1) | (1 << 2) | (1 << 3) | (1 << 4) | (1 << 5) | (1 << 6) |
                                       (1 << 8);

  // Set by the top before the environment is built
  virtual kz_ar_tb_if      tb_vif;
  virtual kz_ar_tb_node_if node_vif [MaxEngines];

  // RETX_TIME of each engine as last written, for the checks of sends after a failure
  int unsigned retx_setting[MaxEngines] = '{default: DefaultRetxTime};

  int unsigned error_count = 0;
  int unsigned error_print_limit = 200;

  function automatic int unsigned now();
    return tb_vif.cycle;
  endfunction

  function automatic void tb_error(string text);
    error_count++;
    if (error_count <= error_print_limit) $error("cycle %0d: %s", now(), text);
    else if (error_count == error_print_limit + 1) $error("more errors follow, counted only");
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit [127:0] random_flit();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic string counter_name(int index);
    counter_e counter;
    counter = counter_e'(index);
    return counter.name();
  endfunction

  function automatic int unsigned type_bytes(dtype_e dtype);
    return dtype == TypeBf16 ? 2 : 4;
  endfunction

  typedef class kz_ar_tb_scoreboard;
  typedef class kz_ar_tb_env;

  `include "kz_ar_tb_packet.svh"
  `include "kz_ar_tb_network.svh"
  `include "kz_ar_tb_memory.svh"
  `include "kz_ar_tb_host.svh"
  `include "kz_ar_tb_apb.svh"
  `include "kz_ar_tb_firmware.svh"
  `include "kz_ar_tb_coll.svh"
  `include "kz_ar_tb_scoreboard.svh"
  `include "kz_ar_tb_env.svh"
  `include "kz_ar_tb_tests.svh"

  kz_ar_tb_env env;

endpackage
