# prove: a bound head's bank stays live with its epoch; its escape lookup reads that bank and answers with its bank and epoch; with the controller rules
[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_router.f kz_reconfig_narrow_pkg.sv kz_reconfig_checker.sv kz_reconfig_env.sv lookup_formal.sv --top lookup_formal
prep -top lookup_formal

[files]
../../rtl/kz_router.f
../../dv/unit/reconfig/kz_reconfig_narrow_pkg.sv
../../dv/unit/reconfig/kz_reconfig_checker.sv
../../dv/unit/reconfig/kz_reconfig_env.sv
lookup_formal.sv
