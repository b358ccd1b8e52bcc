// Attach the cover points to every lcr_top instance

bind lcr_top lcr_cover #(
    .LANES(LANES)
) u_cover (
    .clk            (clk),
    .core_rst_n     (core_rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tkeep_high(m_axis_tkeep[10*LANES/8-1:10*LANES/16]),
    .ing_missing    (ing_missing),
    .agc_fade_start (agc_fade_start),
    .agc_fade_end   (agc_fade_end),
    .dop_applied    (dop_applied),
    .dop_late       (dop_late),
    .fll_f_fll      (fll_f_fll),
    .pll_state      (pll_state),
    .pll_gear_trk   (pll_gear_trk),
    .pll_nu_high    (pll_nu[47:16]),
    .pll_handoff_ack(pll_handoff_ack),
    .dec_lock_gained(dec_lock_gained),
    .dec_lock_lost  (dec_lock_lost),
    .dec_slip       (dec_slip),
    .dec_slip_neg   (dec_slip_neg),
    .dec_drop       (dec_drop),
    .csr_det_linear (csr_det_linear),
    .csr_freq_clamp (csr_freq_clamp),
    .csr_commit_busy(u_csr.csr_commit_busy),
    .obuf_count     (u_decide.u_obuf.obuf_count)
);
