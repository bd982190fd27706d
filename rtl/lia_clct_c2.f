+define+LIA_NUM_CFEBS=2
-F lia_clct.f
