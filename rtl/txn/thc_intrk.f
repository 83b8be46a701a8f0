${THC_ROOT}/rtl/txn/thc_in_trk_pkg.sv
${THC_ROOT}/rtl/txn/thc_in_trk_free.sv
${THC_ROOT}/rtl/txn/thc_in_trk_queue.sv
${THC_ROOT}/rtl/txn/thc_in_trk_count.sv
${THC_ROOT}/rtl/txn/thc_in_trk_b2d.sv
${THC_ROOT}/rtl/txn/thc_in_trk_merge.sv
${THC_ROOT}/rtl/txn/thc_in_trk_lanes.sv
${THC_ROOT}/rtl/txn/thc_in_trk_ack.sv
${THC_ROOT}/rtl/txn/thc_in_trk_req.sv
${THC_ROOT}/rtl/txn/thc_in_trk_ans.sv
${THC_ROOT}/rtl/txn/thc_in_trk_snp.sv
${THC_ROOT}/rtl/txn/thc_in_trk_link.sv
${THC_ROOT}/rtl/txn/thc_in_trk_half.sv
${THC_ROOT}/rtl/txn/thc_in_trk.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_pkg.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_keep.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_intake.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_answer.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_wheel.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_sweep.sv
${THC_ROOT}/rtl/txn/thc_snp_retry_out.sv
${THC_ROOT}/rtl/txn/thc_snp_retry.sv
