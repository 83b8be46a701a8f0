-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/link/thc_lane.f
${THC_ROOT}/dv/lane/tb_lane_model_pkg.sv
${THC_ROOT}/dv/lane/tb_lane_pair.sv
