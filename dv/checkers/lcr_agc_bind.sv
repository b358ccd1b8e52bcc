// Attach the AGC checker to every lcr_agc instance

bind lcr_agc lcr_agc_checker u_agc_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ing_valid_s1   (ing_valid_s1),
    .ing_first_s1   (ing_first_s1),
    .ing_gap_s1     (ing_gap_s1),
    .ing_commit_s1  (ing_commit_s1),
    .ing_blk_s1     (ing_blk_s1),
    .pll_state      (pll_state),
    .agc_valid_s3   (agc_valid_s3),
    .agc_first_s3   (agc_first_s3),
    .agc_gap_s3     (agc_gap_s3),
    .agc_commit_s3  (agc_commit_s3),
    .agc_blk_s3     (agc_blk_s3),
    .agc_settled    (agc_settled),
    .agc_gain       (agc_gain),
    .settle_count   (settle_count),
    .settle_n_active(settle_n_active)
);
