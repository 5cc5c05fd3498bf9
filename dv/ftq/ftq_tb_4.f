+define+LVF_FTQ_TB_ENTRIES=4
-f dv/ftq/ftq_tb.f
