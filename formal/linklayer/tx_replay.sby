# bmc depth 20: transmitter window, tx_ack and tx_next follow the partner's acks and the router's writes, at most 27 flits held under 27 router credits, new flits sent in order, a watched flit sent only while held (or once more from the flit register as it is freed) and always with its own payload, across NAKs, the replay timer and a resume
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_link.f kz_ll_tx_harness.sv --top kz_ll_tx_harness -G CheckCredit=0
prep -top kz_ll_tx_harness

[files]
../../rtl/kz_link.f
kz_ll_tx_harness.sv
