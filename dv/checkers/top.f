dv/checkers/dmi_ifu_checker.sv
dv/checkers/dmi_override_checker.sv
dv/checkers/dmi_itlb_walk_checker.sv
dv/checkers/dmi_exit_record_checker.sv
