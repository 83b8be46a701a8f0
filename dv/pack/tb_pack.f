-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/txn/thc_txn_pkg.f
-f ${THC_ROOT}/rtl/txn/thc_pack.f
${THC_ROOT}/dv/pack/tb_pack.sv
-f ${THC_ROOT}/formal/credit/credit_sim.f
