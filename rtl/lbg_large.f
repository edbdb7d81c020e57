// Large build: four chains, two lanes
-f rtl/lbg_common.f
rtl/top/lbg_top.sv
