-f ${THC_ROOT}/rtl/thc_full.f
+incdir+${THC_ROOT}/dv/top
${THC_ROOT}/dv/common/thc_backplane.sv
${THC_ROOT}/dv/top/tb_top_pkg.sv
${THC_ROOT}/dv/top/tb_top_fabric.sv
${THC_ROOT}/dv/top/tb_top.sv
${THC_ROOT}/dv/top/tb_top_hold.sv
${THC_ROOT}/dv/top/tb_top_regs_dpi.c
-f ${THC_ROOT}/formal/once/once_sim.f
