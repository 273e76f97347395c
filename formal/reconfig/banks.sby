# prove: one current bank; live banks have distinct epochs; retire only of a drained bank; epoch kept while live; free bank empty; resident and event views; drain check sound within 2^4 cycles
[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f kz_router.f kz_reconfig_narrow_pkg.sv kz_reconfig_checker.sv kz_reconfig_env.sv reconfig_formal.sv --top reconfig_formal
prep -top reconfig_formal

[files]
../../rtl/kz_router.f
../../dv/unit/reconfig/kz_reconfig_narrow_pkg.sv
../../dv/unit/reconfig/kz_reconfig_checker.sv
../../dv/unit/reconfig/kz_reconfig_env.sv
reconfig_formal.sv
