dv/checkers/dmi_ftq_shadow.sv
dv/checkers/dmi_ftq_checker.sv
