${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/reconfig/kz_mailbox.sv
${KZ_ROOT}/dv/unit/mailbox/kz_mailbox_checker.sv
${KZ_ROOT}/dv/unit/mailbox/tb_mailbox.sv
