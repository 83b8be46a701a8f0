-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/link/thc_train.f
-f ${THC_ROOT}/rtl/link/thc_lane.f
-f ${THC_ROOT}/rtl/link/thc_llr.f
-f ${THC_ROOT}/rtl/txn/thc_txn_pkg.f
-f ${THC_ROOT}/rtl/txn/thc_pack.f
${THC_ROOT}/rtl/txn/thc_route_recovery.sv
${THC_ROOT}/rtl/top/thc_report_hold.sv
-f ${THC_ROOT}/rtl/txn/thc_fab.f
-f ${THC_ROOT}/rtl/txn/thc_intrk.f
-f ${THC_ROOT}/rtl/top/thc_top.f
