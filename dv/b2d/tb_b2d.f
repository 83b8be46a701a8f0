-f ${THC_ROOT}/rtl/common/common.f
${THC_ROOT}/rtl/txn/thc_in_trk_merge.sv
${THC_ROOT}/rtl/txn/thc_fab_port_tx.sv
${THC_ROOT}/dv/b2d/tb_b2d.sv
