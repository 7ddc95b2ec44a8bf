// Reduced layout build, listed ahead of the design's own file lists
+define+BLM_REDUCED
