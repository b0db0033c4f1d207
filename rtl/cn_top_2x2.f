-f rtl/cn_top.f
-GMESH_ROWS=2
-GMESH_COLS=2
