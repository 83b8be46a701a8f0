-f ${THC_ROOT}/rtl/common/common.f
${THC_ROOT}/rtl/top/thc_report_hold.sv
${THC_ROOT}/dv/route/tb_report_hold.sv
