[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DTHC_NO_ASSERT -I common thc_pkg.sv thc_route.sv thc_route_recovery.sv thc_route_formal.sv --top thc_route_formal
prep -flatten -top thc_route_formal
opt -fast

[files]
common/thc_assert.svh ../../rtl/common/thc_assert.svh
../../rtl/common/thc_pkg.sv
../../rtl/txn/thc_route.sv
../../rtl/txn/thc_route_recovery.sv
thc_route_formal.sv
