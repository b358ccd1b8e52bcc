// Attach the FLL checker to every lcr_fll instance

bind lcr_fll lcr_fll_checker u_fll_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .pll_state        (pll_state),
    .fll_commit_s6    (fll_commit_s6),
    .fll_cfg_s7       (fll_cfg_s7),
    .fll_thresh_s7    (fll_thresh_s7),
    .fll_clamp_s7     (fll_clamp_s7),
    .csr_fll_win_first(csr_fll_win_first),
    .csr_fll_win      (csr_fll_win),
    .csr_fll_gain_sh  (csr_fll_gain_sh),
    .csr_fll_handoff_n(csr_fll_handoff_n),
    .csr_fll_gate     (csr_fll_gate),
    .csr_fll_thresh   (csr_fll_thresh),
    .csr_freq_clamp   (csr_freq_clamp),
    .pll_handoff_ack  (pll_handoff_ack),
    .pll_fll_restart  (pll_fll_restart),
    .fll_valid_s7     (fll_valid_s7),
    .fll_accumulate   (fll_accumulate),
    .fll_close        (fll_close),
    .fll_prep         (fll_prep),
    .fll_due          (fll_due),
    .fll_f_fll        (fll_f_fll),
    .fll_handoff_req  (fll_handoff_req),
    .fll_estimate     (fll_estimate),
    .fll_update       (fll_update)
);
