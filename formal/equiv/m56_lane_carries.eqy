# M56: lane_carries is 1 instead of 0 in the default branch of the width case of the transmit lanes
#
# flits_i and tx_width_i of the lanes come from the controller (kz_ll_ctrl):
# flits_o from state_q and resume_q, tx_width_o from tx_width_q. The proof top
# m56_lane_tx_ctrl joins the two units exactly as kz_link does and leaves every
# other input of the controller free, so it covers whatever the registers and
# the other units can drive. It belongs to the proof, not to the design, so
# both sides read it from the gold tree.
#
# lane_carries itself differs while the width is none and is left unmatched.

[gold]
read_slang -D SYNTHESIS --top m56_lane_tx_ctrl @PARAMS@ @GOLD@/rtl/pkg/kz_pkg.sv @GOLD@/rtl/linklayer/kz_ll_pkg.sv @GOLD@/rtl/linklayer/kz_ll_ctrl.sv @GOLD@/rtl/linklayer/kz_ll_lane_tx.sv @GOLD@/formal/equiv/m56_lane_tx_ctrl.sv
prep -top m56_lane_tx_ctrl
opt_clean

[gate]
read_slang -D SYNTHESIS --top m56_lane_tx_ctrl @PARAMS@ @GATE@/rtl/pkg/kz_pkg.sv @GATE@/rtl/linklayer/kz_ll_pkg.sv @GATE@/rtl/linklayer/kz_ll_ctrl.sv @GATE@/rtl/linklayer/kz_ll_lane_tx.sv @GOLD@/formal/equiv/m56_lane_tx_ctrl.sv
prep -top m56_lane_tx_ctrl
opt_clean

[match *]
gold-nomatch u_lane_tx.lane_carries

# One partition, so that the controller's state and the lanes are proved together
[partition *]
merge *

# A fixed induction depth is not enough, because the controller can stay in a
# retrain for any number of cycles, so the invariant is left to PDR after
# signal correspondence has simplified the miter
[strategy sby]
use sby
engine abc &get -n; &scorr; &put; pdr
