// Attaches the prediction unit reference model to every dmi_bpu.
bind dmi_bpu dmi_bpu_model #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .FTQ_IDX_W  (FTQ_IDX_W),
    .ITTAGE     (1)
) u_tlm_bpu (.*);
