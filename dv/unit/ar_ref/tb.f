+incdir+${KZ_ROOT}/dv/ar
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/rtl/allreduce/kz_ar_pkg.sv
${KZ_ROOT}/dv/ar/kz_ar_ref_pkg.sv
${KZ_ROOT}/dv/unit/ar_ref/tb_ar_ref.sv
