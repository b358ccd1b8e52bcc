// Binds the NCO and rotator checker into every lcr_nco_rot.
bind lcr_nco_rot lcr_nco_rot_checker #(
    .LANES(LANES)
) nco_rot_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .agc_valid_s3 (agc_valid_s3),
    .agc_first_s3 (agc_first_s3),
    .agc_gap_s3   (agc_gap_s3),
    .agc_commit_s3(agc_commit_s3),
    .agc_blk_s3   (agc_blk_s3),
    .agc_data_s3  (agc_data_s3),
    .pll_delta    (pll_delta),
    .pll_nu       (pll_nu),
    .f_eph        (f_eph),
    .f_fll        (f_fll),
    .rot_valid_s5 (rot_valid_s5),
    .rot_first_s5 (rot_first_s5),
    .rot_gap_s5   (rot_gap_s5),
    .rot_commit_s5(rot_commit_s5),
    .rot_blk_s5   (rot_blk_s5),
    .rot_data_s5  (rot_data_s5),
    .nco_phase    (nco_phase),
    .nco_freq     (nco_freq),
    .nco_base     (nco_base)
);
