dv/checkers/dmi_itlb_checker.sv
