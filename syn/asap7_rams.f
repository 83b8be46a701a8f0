${THC_ROOT}/rtl/common/thc_ram_1p_asap7.sv
${THC_ROOT}/rtl/common/thc_ram_1r1w_asap7.sv
