// ogv_vrf_bind: binds ogv_vrf_chk into every ogv_vrf (simulation only).
bind ogv_vrf ogv_vrf_chk #(
    .CFG(CFG)
) u_vrf_chk (
    .clk     (clk),
    .rst_ni  (rst_ni),
    .fma_req (fma_req),
    .fma_slot(fma_slot),
    .fma_bank(fma_bank),
    .sh_req  (sh_req),
    .sh_slot (sh_slot),
    .sh_bank (sh_bank),
    .sh_gnt  (sh_gnt)
);
