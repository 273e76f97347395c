# bmc depth 20: receiver order, the n-th flit passed to the router since the last link reset is flit n of the source, intact and once, and never one the source has not sent, across held flits, losses, replays, duplicates and retrains
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_link.f kz_ll_rx_harness.sv --top kz_ll_rx_harness -G CheckCredit=0
prep -top kz_ll_rx_harness

[files]
../../rtl/kz_link.f
kz_ll_rx_harness.sv
