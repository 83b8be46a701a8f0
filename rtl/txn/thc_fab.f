${THC_ROOT}/rtl/txn/thc_out_trk_pkg.sv
${THC_ROOT}/rtl/txn/thc_fab_port_queue.sv
${THC_ROOT}/rtl/txn/thc_fab_port_lines.sv
${THC_ROOT}/rtl/txn/thc_fab_port_rx.sv
${THC_ROOT}/rtl/txn/thc_fab_port_tx.sv
${THC_ROOT}/rtl/txn/thc_fab_port.sv
${THC_ROOT}/rtl/txn/thc_out_trk_free.sv
${THC_ROOT}/rtl/txn/thc_out_trk_bank.sv
${THC_ROOT}/rtl/txn/thc_out_trk_intake.sv
${THC_ROOT}/rtl/txn/thc_out_trk_open.sv
${THC_ROOT}/rtl/txn/thc_out_trk_ack.sv
${THC_ROOT}/rtl/txn/thc_out_trk.sv
