[tasks]
bmc full
bmc_nowait
bmc_header_lost
cover full
cover_deep deep
cover_nested deep
prove full

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 26
bmc_nowait: mode bmc
bmc_nowait: depth 25
bmc_header_lost: mode bmc
bmc_header_lost: depth 26
cover: mode cover
cover: depth 30
deep: mode cover
cover_deep: depth 80
cover_nested: depth 120

[engines]
prove: abc pdr
bmc: abc bmc3
bmc_nowait: abc bmc3
bmc_header_lost: abc bmc3
cover: smtbmc yices
deep: smtbmc yices

[script]
full: read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_handoff_check.sv thc_handoff_formal.sv --top thc_handoff_formal
cover_deep: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_HANDOFF_DEEP -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_handoff_check.sv thc_handoff_formal.sv --top thc_handoff_formal
cover_nested: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_HANDOFF_DEEP -DTHC_HANDOFF_NESTED -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_handoff_check.sv thc_handoff_formal.sv --top thc_handoff_formal
bmc_nowait: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_HANDOFF_NO_COPY_WAIT -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_handoff_check.sv thc_handoff_formal.sv --top thc_handoff_formal
bmc_header_lost: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_HANDOFF_HEADER_LOST -I common thc_pkg.sv thc_crc32.sv thc_ram_1p.sv thc_fifo.sv thc_llr_tsrc.sv thc_llr_tx.sv thc_llr_tx_pipe.sv thc_llr_rx.sv thc_llr_core.sv thc_llr_order_check.sv thc_handoff_check.sv thc_handoff_formal.sv --top thc_handoff_formal
prep -flatten -top thc_handoff_formal
# The deep covers keep the CRC check and the idle fill, because no flit is
# corrupted there, and start every register and RAM word without a reset
# at zero, so they follow a single trace.
~deep: cutpoint w:*crc_match w:*lfsr_q
memory_map
deep: setundef -zero -init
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
