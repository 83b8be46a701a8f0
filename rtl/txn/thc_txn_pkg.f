${THC_ROOT}/rtl/txn/thc_txn_pkg.sv
