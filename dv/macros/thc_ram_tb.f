-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/dv/macros/macros.f
${THC_ROOT}/dv/macros/thc_ram_1p_check.sv
${THC_ROOT}/dv/macros/thc_ram_1r1w_check.sv
${THC_ROOT}/dv/macros/thc_ram_tb.sv
