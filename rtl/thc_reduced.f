+define+THC_REDUCED
-f ${THC_ROOT}/rtl/thc_full.f
