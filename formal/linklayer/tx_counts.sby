# prove: transmitter credit running counts are the router pulses taken while link_up is high since the last link reset
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_link.f kz_ll_tx_harness.sv --top kz_ll_tx_harness -G CheckWindow=0 -G CheckWatch=0
prep -top kz_ll_tx_harness

[files]
../../rtl/kz_link.f
kz_ll_tx_harness.sv
