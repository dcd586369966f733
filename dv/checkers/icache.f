dv/checkers/dmi_icache_checker.sv
dv/checkers/dmi_miss_checker.sv
dv/checkers/dmi_icache_cover.sv
dv/checkers/dmi_pf_buffer_checker.sv
dv/checkers/dmi_fencei_checker.sv
dv/checkers/dmi_event_backlog_checker.sv
dv/checkers/dmi_ic_mark_checker.sv
