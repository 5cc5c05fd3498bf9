+define+LVF_TB_NETLIST
+define+LVF_TB_NO_RAS
+define+LVF_TB_NO_TAGE
-f dv/top/tb.f
