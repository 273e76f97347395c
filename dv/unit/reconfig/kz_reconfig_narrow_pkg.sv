// Configuration with a 4-bit bank event counter, whose wrap the drain check must survive
package kz_reconfig_narrow_pkg;
  import kz_pkg::*;

  localparam int unsigned NarrowEventBits = 4;

  function automatic kz_cfg_t narrow_cfg();
    kz_cfg_t cfg;
    cfg = KzDefaultCfg;
    cfg.BankEventBits = NarrowEventBits;
    return cfg;
  endfunction

  localparam kz_cfg_t NarrowCfg = narrow_cfg();
endpackage
