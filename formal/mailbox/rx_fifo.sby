# prove: receive fill and bound; no push into a full FIFO; credits are the free slots; no credit while disabled; watched flit read in order once
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_router.f kz_mailbox_checker.sv mailbox_formal.sv --top mailbox_formal
prep -top mailbox_formal

[files]
../../rtl/kz_router.f
../../dv/unit/mailbox/kz_mailbox_checker.sv
mailbox_formal.sv
