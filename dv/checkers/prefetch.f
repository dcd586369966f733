dv/checkers/dmi_prefetch_checker.sv
