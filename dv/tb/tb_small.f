+define+TB_SMALL
-f rtl/fsn_small.f
-f dv/tb/tb_files.f
