-f rtl/fsn_rtl.f
rtl/fsn_top_small.sv
