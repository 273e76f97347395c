# prove: count, full, drop and sticky overflow; watched entry read in order once; watched kind waits per port and keeps the oldest stamp
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_router.f event_fifo_formal.sv --top event_fifo_formal
prep -top event_fifo_formal

[files]
../../rtl/kz_router.f
event_fifo_formal.sv
