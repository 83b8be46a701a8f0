[tasks]
bmc
bmc_nowait
cover
prove

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 25
bmc_nowait: mode bmc
bmc_nowait: depth 25
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
bmc: abc bmc3
bmc_nowait: abc bmc3
cover: smtbmc yices

[script]
~bmc_nowait: read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_handoff_check.sv thc_handoff_formal.sv --top thc_handoff_formal
bmc_nowait: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_HANDOFF_NO_COPY_WAIT -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_handoff_check.sv thc_handoff_formal.sv --top thc_handoff_formal
prep -flatten -top thc_handoff_formal
cutpoint w:*crc_match w:*lfsr_q
opt -fast

[files]
common/thc_assert.svh ../../rtl/common/thc_assert.svh
../../rtl/common/thc_pkg.sv
../../rtl/common/thc_crc32.sv
../../rtl/common/thc_ram_1p.sv
../../rtl/common/thc_fifo.sv
../../rtl/link/thc_llr_tsrc.sv
../../rtl/link/thc_llr_tx.sv
../../rtl/link/thc_llr_tx_pipe.sv
../../rtl/link/thc_llr_rx.sv
../../rtl/link/thc_llr_core.sv
../llr/thc_llr_order_check.sv
thc_handoff_check.sv
thc_handoff_formal.sv
