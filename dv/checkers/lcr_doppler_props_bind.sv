// Attach lcr_doppler_props to every lcr_doppler
bind lcr_doppler lcr_doppler_props u_doppler_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .ing_blk_s1  (ing_blk_s1),
    .csr_dq_push (csr_dq_push),
    .csr_dq_flush(csr_dq_flush),
    .csr_dq_start(csr_dq_start),
    .csr_dq_freq (csr_dq_freq),
    .csr_dq_rate (csr_dq_rate),
    .dop_f_eph   (dop_f_eph),
    .dop_applied (dop_applied),
    .dop_late    (dop_late),
    .dop_count   (dop_count),
    .dop_full    (dop_full),
    .dop_empty   (dop_empty)
);
