-f ${THC_ROOT}/rtl/thc_full.f
${THC_ROOT}/dv/common/thc_backplane.sv
${THC_ROOT}/dv/mesh/tb_mesh_pkg.sv
${THC_ROOT}/dv/mesh/tb_mesh_fabric.sv
${THC_ROOT}/dv/mesh/tb_mesh.sv
${THC_ROOT}/dv/top/tb_top_regs_dpi.c
${THC_ROOT}/dv/mesh/tb_mesh_regs_dpi.c
