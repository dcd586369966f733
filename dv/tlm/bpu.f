+incdir+rtl/include
dv/tlm/dmi_tlm_pkg.sv
dv/tlm/dmi_bpu_model.sv
dv/tlm/dmi_bpu_bind.sv
