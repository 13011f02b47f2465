-f rtl/fsn_rtl.f
