-f ${THC_ROOT}/syn/asap7_rams.f
${THC_ROOT}/dv/macros/thc_fakeram_model.sv
${THC_ROOT}/dv/macros/thc_fakeregfile_model.sv
${THC_ROOT}/dv/macros/fakeram7_256x256.sv
${THC_ROOT}/dv/macros/fakeram7_64x256.sv
${THC_ROOT}/dv/macros/fakeregfile_128x64.sv
${THC_ROOT}/dv/macros/fakeregfile_64x64.sv
${THC_ROOT}/dv/macros/fakeregfile_32x46.sv
