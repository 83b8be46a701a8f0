${THC_ROOT}/formal/credit/thc_credit_check.sv
${THC_ROOT}/formal/credit/thc_credit_queue_check.sv
${THC_ROOT}/formal/credit/thc_credit_bind.sv
${THC_ROOT}/formal/credit/thc_credit_queue_bind.sv
