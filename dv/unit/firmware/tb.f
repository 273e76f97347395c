+incdir+${KZ_ROOT}/dv/tb
${KZ_ROOT}/rtl/pkg/kz_pkg.sv
${KZ_ROOT}/dv/unit/firmware/tb_firmware.sv
