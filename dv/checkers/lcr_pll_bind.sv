// Attaches lcr_pll_checker to every lcr_pll.

bind lcr_pll lcr_pll_checker u_lcr_pll_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .pll_valid_s7    (u_filter.pll_valid_s7),
    .pll_gap_s7      (u_filter.pll_gap_s7),
    .csr_enable      (csr_enable),
    .csr_reacquire   (csr_reacquire),
    .agc_fade        (agc_fade),
    .fll_handoff_req (fll_handoff_req),
    .fll_f_fll       (fll_f_fll),
    .fll_handoff_step(fll_handoff_step),
    .pll_freq_clamp  (u_filter.u_loop.pll_freq_clamp_active),
    .pll_delta       (pll_delta),
    .pll_nu          (pll_nu),
    .pll_state       (pll_state),
    .pll_lock_clear  (pll_lock_clear),
    .pll_handoff_ack (pll_handoff_ack),
    .pll_hold        (pll_hold),
    .pll_stale       (pll_stale),
    .pll_agc_restart (pll_agc_restart),
    .pll_fll_restart (pll_fll_restart),
    .pll_return_entry(u_filter.u_seq.pll_return_entry)
);
