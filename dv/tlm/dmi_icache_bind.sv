// Attaches the L1I contents reference model to every dmi_icache.
bind dmi_icache dmi_icache_model #(
    .VARIANT   (VARIANT),
    .FTQ_IDX_W (FTQ_IDX_W),
    .MSHR_COUNT(MSHR_COUNT)
) u_tlm_icache (
    .*
);
