+define+LVF_FTQ_TB_ENTRIES=8
-f dv/ftq/ftq_tb.f
