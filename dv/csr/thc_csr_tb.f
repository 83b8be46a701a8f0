-f ${THC_ROOT}/rtl/common/common.f
-f ${THC_ROOT}/rtl/top/thc_csr.f
${THC_ROOT}/dv/csr/thc_csr_tb.sv
${THC_ROOT}/dv/csr/csr_regs_dpi.c
