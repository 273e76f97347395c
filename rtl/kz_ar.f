${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_pkg.sv
${KZ_ROOT}/rtl/common/kz_fifo.sv
${KZ_ROOT}/rtl/common/kz_ram_1r1w.sv
${KZ_ROOT}/rtl/common/kz_rr_arbiter.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_reduce_fp.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_reduce.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_mem.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_pkt_buf.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_port.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_sched_plan.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_sched_flood.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_sched.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_counters.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_regs.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_tx_walk.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_tx_window.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_tx_fwd.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_tx_ctrl.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_tx_queue.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_tx_out.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_tx.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_combine.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_rx_ack.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_rx.sv
${KZ_ROOT}/rtl/allreduce/kz_ar.sv
