+define+QORD_MODE=2
+define+QORD_STALL_ABORT
-f dv/unit/qord/qord_rtl.f
dv/unit/qord/tb_qord.sv
