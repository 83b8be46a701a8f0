-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/link/thc_train.f
-f ${THC_ROOT}/rtl/link/thc_lane.f
-f ${THC_ROOT}/rtl/link/thc_llr.f
+incdir+${THC_ROOT}/dv/link
${THC_ROOT}/dv/common/thc_backplane.sv
${THC_ROOT}/dv/link/tb_link_pkg.sv
${THC_ROOT}/dv/link/tb_link_side.sv
${THC_ROOT}/dv/link/tb_link.sv
