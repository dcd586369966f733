dv/tb/tb_pkg.sv
dv/tb/tb_f2_redirect.sv
dv/tb/tb_synth.sv
dv/tb/tb_l2_axi.sv
dv/tb/tb_l2_hint.sv
dv/tb/tb_miss_probe.sv
dv/tb/tb_l2_tlb.sv
dv/tb/tb_pdr_monitor.sv
dv/tb/tb_override_monitor.sv
dv/tb/tb_first_line.sv
dv/tb/tb_backend.sv
dv/tb/tb_top.sv
