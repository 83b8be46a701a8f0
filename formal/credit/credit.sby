[tasks]
prove whole
cover whole
cover_narrow
cover_line

[options]
prove: mode prove
prove: depth 2
prove: timeout 1800
cover: mode cover
cover: depth 40
cover_narrow: mode cover
cover_narrow: depth 20
cover_line: mode cover
cover_line: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices
cover_narrow: smtbmc yices
cover_line: smtbmc yices

[script]
whole: read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_pack_queue.sv thc_pack_stream.sv thc_pack_flit.sv thc_pack.sv thc_unpack_queue.sv thc_unpack_flit.sv thc_unpack_stream.sv thc_unpack.sv thc_credit_check.sv thc_credit_queue_check.sv thc_credit_queue_bind.sv thc_credit_formal.sv --top thc_credit_formal
cover_narrow: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_CREDIT_NARROW -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_pack_queue.sv thc_pack_stream.sv thc_pack_flit.sv thc_pack.sv thc_unpack_queue.sv thc_unpack_flit.sv thc_unpack_stream.sv thc_unpack.sv thc_credit_check.sv thc_credit_queue_check.sv thc_credit_queue_bind.sv thc_credit_formal.sv --top thc_credit_formal
cover_line: read_slang -DFORMAL -DTHC_NO_ASSERT -DTHC_CREDIT_NARROW_LINE -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_pack_queue.sv thc_pack_stream.sv thc_pack_flit.sv thc_pack.sv thc_unpack_queue.sv thc_unpack_flit.sv thc_unpack_stream.sv thc_unpack.sv thc_credit_check.sv thc_credit_queue_check.sv thc_credit_queue_bind.sv thc_credit_formal.sv --top thc_credit_formal
hierarchy -top thc_credit_formal
proc
flatten
# Case tables become logic. As ROMs they would be state that the induction
# may start from any value.
memory_map -rom-only
opt_clean
# The steps of prep without its two design checks, which took about 80 s of
# the elaboration on the wide data paths. The proof flow checks the design
# once more on its own.
hierarchy -check -top thc_credit_formal
future
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast
sort

[files]
common/thc_assert.svh ../../rtl/common/thc_assert.svh
../../rtl/common/thc_pkg.sv
../../rtl/common/thc_ram_1r1w.sv
../../rtl/txn/thc_txn_pkg.sv
../../rtl/txn/thc_pack_queue.sv
../../rtl/txn/thc_pack_stream.sv
../../rtl/txn/thc_pack_flit.sv
../../rtl/txn/thc_pack.sv
../../rtl/txn/thc_unpack_queue.sv
../../rtl/txn/thc_unpack_flit.sv
../../rtl/txn/thc_unpack_stream.sv
../../rtl/txn/thc_unpack.sv
thc_credit_check.sv
thc_credit_queue_check.sv
thc_credit_queue_bind.sv
thc_credit_formal.sv
