+incdir+${THC_ROOT}/rtl/common
${THC_ROOT}/formal/llr/thc_llr_order_check.sv
${THC_ROOT}/dv/llr/tb_llr_channel.sv
${THC_ROOT}/dv/llr/tb_llr.sv
