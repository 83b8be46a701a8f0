${THC_ROOT}/formal/credit/thc_credit_check.sv
${THC_ROOT}/formal/credit/thc_credit_bind.sv
