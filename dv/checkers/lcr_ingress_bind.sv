// Attach the ingress checker to every lcr_ingress instance

bind lcr_ingress lcr_ingress_checker u_ingress_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .csr_enable     (csr_enable),
    .csr_commit_req (csr_commit_req),
    .pps_sync       (pps_sync),
    .ing_valid_s1   (ing_valid_s1),
    .ing_first_s1   (ing_first_s1),
    .ing_gap_s1     (ing_gap_s1),
    .ing_commit_s1  (ing_commit_s1),
    .ing_blk_s1     (ing_blk_s1),
    .ing_running    (ing_running),
    .ing_missing    (ing_missing),
    .ing_blkcnt     (ing_blkcnt),
    .ing_pps_capture(ing_pps_capture),
    .ing_pps_event  (ing_pps_event)
);
