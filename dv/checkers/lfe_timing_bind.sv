// Attach the timing checker to every lfe_timing instance

bind lfe_timing lfe_timing_checker u_timing_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .tim_valid_s6   (tim_valid_s6),
    .csr_enable     (csr_enable),
    .csr_reacquire  (csr_reacquire),
    .lvl_fade       (lvl_fade),
    .lvl_settled    (lvl_settled),
    .tim_code       (tim_code),
    .tim_nu         (tim_nu),
    .tim_phi        (u_loop.tim_phi),
    .max_step       (u_loop.max_step),
    .tim_locked     (tim_locked),
    .tim_lock_gained(tim_lock_gained),
    .tim_lock_lost  (tim_lock_lost),
    .seq_state      (seq_state),
    .seq_hold       (seq_hold),
    .seq_cma_run    (seq_cma_run),
    .seq_tap_init   (seq_tap_init),
    .seq_gate_clear (seq_gate_clear),
    .seq_fade_start (seq_fade_start),
    .seq_fade_end   (seq_fade_end),
    .seq_hold_limit (seq_hold_limit)
);
