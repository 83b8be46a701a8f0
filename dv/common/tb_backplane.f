-f ${THC_ROOT}/rtl/common/common.f
${THC_ROOT}/dv/common/thc_backplane.sv
${THC_ROOT}/dv/common/tb_backplane.sv
