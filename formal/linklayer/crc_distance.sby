# prove: no error of one to three bits in a 192-bit link flit leaves its CRC-24 matching
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_link.f kz_ll_crc_harness.sv --top kz_ll_crc_harness
prep -top kz_ll_crc_harness

[files]
../../rtl/kz_link.f
kz_ll_crc_harness.sv
