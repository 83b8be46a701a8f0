-f ${THC_ROOT}/rtl/common/common.f
${THC_ROOT}/dv/top/tb_top_pkg.sv
${THC_ROOT}/dv/top/tb_top_fabric.sv
${THC_ROOT}/dv/top/tb_top_model_check.sv
