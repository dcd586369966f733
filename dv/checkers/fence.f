dv/checkers/dmi_fence_mon_checker.sv
