// Small build: one chain, one lane
+define+LBG_SMALL
-f rtl/lbg_common.f
rtl/top/lbg_top.sv
