# M33: show_body_q resets to 1 instead of 0 in the input lane
# parameters: Depth=16,WaitForTail=0 Depth=10,WaitForTail=0 Depth=1,WaitForTail=0 Depth=16,WaitForTail=1 Depth=10,WaitForTail=1 Depth=1,WaitForTail=1
#
# show_body_q and body_written_q are left unmatched, so both registers fall into
# the partition of the logic that reads them. Matched, each would be a cut point,
# and the reset value of show_body_q alone would differ during reset although no
# output of the lane can see it.

[gold]
read_slang -D SYNTHESIS --top kz_input_lane @PARAMS@ @GOLD@/rtl/pkg/kz_pkg.sv @GOLD@/rtl/common/kz_fifo.sv @GOLD@/rtl/input/kz_input_lane.sv
prep -top kz_input_lane
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top kz_input_lane @PARAMS@ @GATE@/rtl/pkg/kz_pkg.sv @GATE@/rtl/common/kz_fifo.sv @GATE@/rtl/input/kz_input_lane.sv
prep -top kz_input_lane
memory_map
opt_clean

[match *]
gold-nomatch show_body_q
gold-nomatch body_written_q

# One partition, where thousands of small ones would each start the solver
[partition *]
merge *

# Induction of depth 1 is enough, because both unmatched registers are reloaded
# from the shared inputs at every clock
[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
