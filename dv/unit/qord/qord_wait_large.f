+define+QORD_MODE=7
-f dv/unit/qord/qord_rtl.f
dv/unit/qord/tb_qord.sv
