dv/checkers/dmi_ifu_checker.sv
