+define+LVF_TB_NO_TAGE
