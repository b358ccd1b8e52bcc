// Attach lcr_decide_checker to every lcr_decide
bind lcr_decide lcr_decide_checker #(
    .LANES(LANES)
) u_decide_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rot_valid_s5        (rot_valid_s5),
    .rot_first_s5        (rot_first_s5),
    .rot_gap_s5          (rot_gap_s5),
    .rot_commit_s5       (rot_commit_s5),
    .csr_soft_scale      (csr_soft_scale),
    .csr_erase_thr       (csr_erase_thr),
    .pll_lock_clear      (pll_lock_clear),
    .dec_soft_scale      (dec_soft_scale),
    .dec_erase_thr       (dec_erase_thr),
    .dec_valid_s6        (dec_valid_s6),
    .dec_first_s6        (dec_first_s6),
    .dec_gap_s6          (dec_gap_s6),
    .dec_commit_s6       (dec_commit_s6),
    .dec_valid_s7        (dec_valid_s7),
    .dec_commit_s7       (dec_commit_s7),
    .dec_soft_s7         (dec_data_s7[5*LANES-1:LANES]),
    .dec_user_s7         (dec_user_s7),
    .dec_slip_pending    (dec_slip_pending),
    .dec_slip_pending_neg(dec_slip_pending_neg),
    .dec_locked          (dec_locked),
    .dec_lock_gained     (dec_lock_gained),
    .dec_lock_lost       (dec_lock_lost),
    .dec_slip            (dec_slip),
    .dec_slip_neg        (dec_slip_neg)
);
