+define+TB_SMALL
+define+QORD_MODE=0
+define+QORD_D32F
-f dv/unit/qord/qord_rtl.f
dv/unit/qord/tb_qord.sv
