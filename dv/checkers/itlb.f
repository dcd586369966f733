dv/checkers/dmi_itlb_checker.sv
dv/checkers/dmi_itlb_cover.sv
