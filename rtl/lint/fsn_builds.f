-f rtl/fsn_rtl.f
rtl/lint/fsn_builds.sv
