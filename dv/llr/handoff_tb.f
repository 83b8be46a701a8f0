+incdir+${THC_ROOT}/rtl/common
+incdir+${THC_ROOT}/dv/llr
${THC_ROOT}/formal/llr/thc_llr_order_check.sv
${THC_ROOT}/formal/handoff/thc_handoff_check.sv
${THC_ROOT}/dv/llr/tb_llr_channel.sv
${THC_ROOT}/dv/llr/tb_handoff.sv
