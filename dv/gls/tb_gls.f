+define+THC_REDUCED
+incdir+${THC_ROOT}/rtl/common
${THC_ROOT}/rtl/common/thc_pkg.sv
${THC_ROOT}/rtl/link/thc_train_pkg.sv
${THC_ROOT}/rtl/link/thc_lane_pkg.sv
${THC_ROOT}/rtl/txn/thc_txn_pkg.sv
${THC_ROOT}/rtl/txn/thc_out_trk_pkg.sv
${THC_ROOT}/rtl/txn/thc_in_trk_pkg.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_pkg.sv
${THC_ROOT}/dv/macros/thc_fakeram_model.sv
${THC_ROOT}/dv/macros/thc_fakeregfile_model.sv
${THC_ROOT}/dv/macros/fakeram7_256x256.sv
${THC_ROOT}/dv/macros/fakeram7_64x256.sv
${THC_ROOT}/dv/macros/fakeregfile_128x64.sv
${THC_ROOT}/dv/macros/fakeregfile_64x64.sv
${THC_ROOT}/dv/macros/fakeregfile_32x46.sv
+incdir+${THC_ROOT}/dv/top
${THC_ROOT}/dv/common/thc_backplane.sv
${THC_ROOT}/dv/top/tb_top_pkg.sv
${THC_ROOT}/dv/top/tb_top_fabric.sv
${THC_ROOT}/dv/top/tb_top.sv
${THC_ROOT}/dv/top/tb_top_regs_dpi.c
${THC_ROOT}/dv/gls/tb_gls_xcheck.sv
${THC_ROOT}/dv/gls/tb_gls_probes.sv
${THC_ROOT}/dv/gls/tb_gls_bind.sv
