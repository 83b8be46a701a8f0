[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_ram_1r1w.sv thc_txn_pkg.sv thc_pack_queue.sv thc_pack_stream.sv thc_pack_flit.sv thc_pack.sv thc_unpack_queue.sv thc_unpack_flit.sv thc_unpack_stream.sv thc_unpack.sv thc_credit_check.sv thc_credit_formal.sv --top thc_credit_formal
prep -flatten -top thc_credit_formal
opt -fast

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
thc_credit_formal.sv
