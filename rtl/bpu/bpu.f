rtl/bpu/lvf_bpu_pkg.sv
rtl/bpu/lvf_tage_pkg.sv
rtl/bpu/lvf_ras_pkg.sv
rtl/bpu/lvf_ittage_pkg.sv
rtl/bpu/lvf_bpu_history.sv
rtl/bpu/lvf_nlp.sv
rtl/bpu/lvf_ubtb.sv
rtl/bpu/lvf_ftb.sv
rtl/bpu/lvf_bimodal.sv
rtl/bpu/lvf_train_write.sv
rtl/bpu/lvf_tage.sv
rtl/bpu/lvf_sc.sv
rtl/bpu/lvf_tage_sc.sv
rtl/bpu/lvf_ras.sv
rtl/bpu/lvf_ittage.sv
rtl/bpu/lvf_local_hist.sv
rtl/bpu/lvf_local.sv
rtl/bpu/lvf_bpu_train.sv
rtl/bpu/lvf_bpu_s3.sv
rtl/bpu/lvf_bpu_core.sv
rtl/bpu/lvf_bpu.sv
