${THC_ROOT}/rtl/txn/thc_pack_queue.sv
${THC_ROOT}/rtl/txn/thc_pack_stream.sv
${THC_ROOT}/rtl/txn/thc_pack_flit.sv
${THC_ROOT}/rtl/txn/thc_pack.sv
${THC_ROOT}/rtl/txn/thc_unpack_queue.sv
${THC_ROOT}/rtl/txn/thc_unpack_flit.sv
${THC_ROOT}/rtl/txn/thc_unpack_stream.sv
${THC_ROOT}/rtl/txn/thc_unpack.sv
${THC_ROOT}/rtl/txn/thc_route.sv
