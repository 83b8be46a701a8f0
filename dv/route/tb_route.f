-f ${THC_ROOT}/rtl/common/common.f
${THC_ROOT}/rtl/txn/thc_route_recovery.sv
${THC_ROOT}/rtl/txn/thc_route.sv
${THC_ROOT}/dv/route/tb_route.sv
