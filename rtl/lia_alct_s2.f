+define+LIA_NUM_SLICES=2
-F lia_alct.f
