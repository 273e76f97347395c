# M78: the send-order walker keeps its range queue through flush cycles that are not starts
#
# The transmitter flushes the walker in every cycle without a running phase and
# starts it in the first running cycle, so every start is also a flush. The
# patched walker therefore keeps its range queue between phases until the next
# start empties it. The miter drives both walkers from the stream tracking of
# kz_ar_tx (active_q, start, flush) and from its take_new, and proves that they
# agree in every cycle in which the transmitter can read them: valid and the
# take while active_q, and the piece, step and last while a piece is offered.
#
# The two walker files go into the libraries gold and gate, and the miter's
# configuration takes one walker from each, so the two roots must be different
# directories. Both are compiled against the design's packages.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top kz_ar_tx_walk_miter_cfg -v gold=@GOLD@/rtl/allreduce/kz_ar_tx_walk.sv -v gate=@GATE@/rtl/allreduce/kz_ar_tx_walk.sv @GOLD@/rtl/pkg/kz_pkg.sv @GOLD@/rtl/allreduce/kz_ar_pkg.sv @GOLD@/formal/equiv/m78_walk_miter.sv
prep -top kz_ar_tx_walk_miter
