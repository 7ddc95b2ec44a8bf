// Reduced layout sizes, listed ahead of rtl/blm_lmon.f
+define+BLM_REDUCED
