${THC_ROOT}/rtl/common/thc_crc32.sv
${THC_ROOT}/rtl/link/thc_llr_tsrc.sv
${THC_ROOT}/rtl/link/thc_llr_tx_pipe.sv
${THC_ROOT}/rtl/link/thc_llr_tx.sv
${THC_ROOT}/rtl/link/thc_llr_rx.sv
${THC_ROOT}/rtl/link/thc_llr_core.sv
${THC_ROOT}/rtl/link/thc_llr.sv
