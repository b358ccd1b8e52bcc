// Attach the CMA checker to every lfe_cma instance

bind lfe_cma lfe_cma_checker u_cma_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_commit_s2     (ing_commit_s2),
    .mode_next         (mode_next),
    .gate_pol          (gate_pol),
    .seq_state         (seq_state),
    .seq_hold          (seq_hold),
    .seq_tap_init      (seq_tap_init),
    .seq_gate_clear    (seq_gate_clear),
    .tim_locked        (tim_locked),
    .lvl_tap0          (lvl_tap0),
    .lvl_y_gt_x        (lvl_y_gt_x),
    .csr_taps          (csr_taps),
    .cma_taps          (cma_taps),
    .cma_mode          (cma_mode),
    .cma_converged     (cma_converged),
    .cma_converged_rise(cma_converged_rise),
    .cma_gate_open     (cma_gate_open),
    .cma_singular      (cma_singular),
    .stats_clear       (stats_clear),
    .stats_update      (stats_update),
    .conv_sh_active    (conv_sh_active)
);
