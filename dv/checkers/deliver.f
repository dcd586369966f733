dv/checkers/dmi_deliver_checker.sv
dv/checkers/dmi_ibuf_checker.sv
