-f rtl/cn_top.f
-GMESH_ROWS=1
-GMESH_COLS=2
-GPES=2
-GIACT_DEPTH=8
-GWGT_DEPTH=8
-GPSUM_DEPTH=4
-GDRAIN_DEPTH=2
-GPPU_LANE_WORDS=1
-GROB_SLOTS=8
-GROB_ORDER_DEPTH=8
-GWRITE_BURSTS=8
