${THC_ROOT}/rtl/link/thc_lane_pkg.sv
${THC_ROOT}/rtl/link/thc_lane_enc.sv
${THC_ROOT}/rtl/link/thc_lane_dec.sv
${THC_ROOT}/rtl/link/thc_lane_health.sv
${THC_ROOT}/rtl/link/thc_lane_ctl.sv
${THC_ROOT}/rtl/link/thc_lane.sv
