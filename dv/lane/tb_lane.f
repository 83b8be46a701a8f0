-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/link/thc_lane.f
${THC_ROOT}/formal/pc/thc_pc_check.sv
${THC_ROOT}/formal/pc/thc_pc_enc_check.sv
${THC_ROOT}/formal/pc/thc_pc_dec_check.sv
${THC_ROOT}/dv/lane/tb_lane_model_pkg.sv
${THC_ROOT}/dv/lane/tb_lane.sv
