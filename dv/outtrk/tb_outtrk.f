-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/txn/thc_txn_pkg.f
-f ${THC_ROOT}/rtl/txn/thc_pack.f
-f ${THC_ROOT}/rtl/txn/thc_fab.f
${THC_ROOT}/dv/outtrk/tb_outtrk.sv
