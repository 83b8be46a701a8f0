${THC_ROOT}/dv/train/tb_train_chan.sv
${THC_ROOT}/dv/train/tb_train.sv
