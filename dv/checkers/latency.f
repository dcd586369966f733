dv/formal/latency_ftq/dmi_ftq_latency_checker.sv
dv/formal/latency_icache/dmi_icache_latency_checker.sv
dv/formal/latency_deliver/dmi_deliver_latency_checker.sv
