${THC_ROOT}/formal/once/thc_once_check.sv
${THC_ROOT}/formal/once/thc_once_bind.sv
