-f rtl/fsn_large.f
-f dv/tb/tb_files.f
