${THC_ROOT}/rtl/top/thc_csr.sv
${THC_ROOT}/rtl/top/thc_peer.sv
${THC_ROOT}/rtl/top/thc_rsp_merge.sv
${THC_ROOT}/rtl/top/thc_rsp_dispatch.sv
${THC_ROOT}/rtl/top/thc_plane.sv
${THC_ROOT}/rtl/top/thc_txn.sv
${THC_ROOT}/rtl/top/thc_top.sv
