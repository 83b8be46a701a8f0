${THC_ROOT}/rtl/link/thc_train_pkg.sv
${THC_ROOT}/rtl/link/thc_train_lock.sv
${THC_ROOT}/rtl/link/thc_train_deskew.sv
${THC_ROOT}/rtl/link/thc_train_tx.sv
${THC_ROOT}/rtl/link/thc_train.sv
