# M73: started_q resets to 1 instead of 0 in the combine path
#
# In the engine the combine path sits in kz_ar_rx, and its phase_i is the
# scheduler's phase register (kz_ar_sched phase_q, reset to 0 on the engine's
# rst_ni). The wrapper gives it exactly that register, with a free next value.
# Start and stop stay free inputs, which covers whatever the receiver and the
# scheduler drive. In the first cycle after reset phase_i.valid is 0, which
# clears started_q in both designs before anything reads it.
#
# started_q and the wrapper's copy of the phase valid bit are left unmatched.
# started_q can keep a value for as long as a phase is open, so no induction
# depth closes its partition, and that partition is proved by PDR instead.
# pending_q goes into the same partition, so that the reset holds it at 0
# there and piece_ready cannot see the reset value of started_q.

[gold]
read_slang -D SYNTHESIS --top kz_ar_combine_context @GOLD@/rtl/pkg/kz_pkg.sv @GOLD@/rtl/allreduce/kz_ar_pkg.sv @GOLD@/rtl/common/kz_ram_1r1w.sv @GOLD@/rtl/allreduce/kz_ar_reduce_fp.sv @GOLD@/rtl/allreduce/kz_ar_reduce.sv @GOLD@/rtl/allreduce/kz_ar_combine.sv @GOLD@/formal/equiv/m73_combine_context.sv
prep -top kz_ar_combine_context
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top kz_ar_combine_context @GATE@/rtl/pkg/kz_pkg.sv @GATE@/rtl/allreduce/kz_ar_pkg.sv @GATE@/rtl/common/kz_ram_1r1w.sv @GATE@/rtl/allreduce/kz_ar_reduce_fp.sv @GATE@/rtl/allreduce/kz_ar_reduce.sv @GATE@/rtl/allreduce/kz_ar_combine.sv @GOLD@/formal/equiv/m73_combine_context.sv
prep -top kz_ar_combine_context
memory_map
opt_clean

[match *]
gold-nomatch u_combine.started_q
gold-nomatch phase_valid_q
gold-nomatch phase
gold-nomatch u_combine.phase_i

# The readers of started_q and pending_q in one partition, every other net in
# its own
[partition *]
name started u_combine.piece_ready
merge u_combine.piece_ready u_combine.recv_done_q
merge u_combine.piece_ready u_combine.pending_q
merge * \0

[strategy pdr]
apply kz_ar_combine_context.started
use sby
engine abc pdr

# Depth 2, because the unmatched phase valid bit is loaded from the shared
# input at every clock
[strategy sat]
noapply kz_ar_combine_context.started
use sat
depth 2
