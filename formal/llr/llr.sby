[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 36

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_llr_formal.sv --top thc_llr_formal
prep -flatten -top thc_llr_formal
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
thc_llr_order_check.sv
thc_llr_formal.sv
