dv/checkers/dmi_bpu_checker.sv
dv/checkers/dmi_bpu_train_checker.sv
dv/checkers/dmi_ras_checker.sv
dv/checkers/dmi_ubtb_checker.sv
dv/checkers/dmi_bpu_hist_checker.sv
dv/checkers/dmi_bpu_queue_checker.sv
dv/checkers/dmi_ittage_checker.sv
dv/checkers/dmi_ittage_train_checker.sv
dv/checkers/dmi_bpu_fold_checker.sv
