+incdir+${THC_ROOT}/rtl/common
${THC_ROOT}/dv/llr/tb_tsrc.sv
