-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/txn/thc_txn_pkg.f
-f ${THC_ROOT}/rtl/txn/thc_pack.f
-f ${THC_ROOT}/rtl/txn/thc_intrk.f
${THC_ROOT}/dv/intrk/tb_intrk.sv
