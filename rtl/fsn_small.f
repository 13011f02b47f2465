+define+FSN_SMALL
-f rtl/fsn_rtl.f
