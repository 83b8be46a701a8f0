+incdir+${THC_ROOT}/rtl/common
${THC_ROOT}/rtl/common/thc_pkg.sv
${THC_ROOT}/rtl/common/thc_ram_1p.sv
${THC_ROOT}/rtl/common/thc_ram_1r1w.sv
${THC_ROOT}/rtl/common/thc_fifo.sv
${THC_ROOT}/rtl/common/thc_rst_sync.sv
