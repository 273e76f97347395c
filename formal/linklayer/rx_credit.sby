# prove: receiver credits, every pulse to the router was carried by a good flit and each one owed goes out in the next cycle with link_up high, across corrupted flits, duplicates and retrains (k-induction depth 2)
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_link.f kz_ll_rx_harness.sv --top kz_ll_rx_harness -G CheckOrder=0
prep -top kz_ll_rx_harness

[files]
../../rtl/kz_link.f
kz_ll_rx_harness.sv
