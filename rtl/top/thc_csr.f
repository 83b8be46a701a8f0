${THC_ROOT}/rtl/top/thc_csr.sv
