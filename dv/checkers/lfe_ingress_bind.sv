// Attach the ingress checker to every lfe_ingress instance

bind lfe_ingress lfe_ingress_checker #(
    .LANES(LANES)
) u_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .csr_enable       (csr_enable),
    .csr_commit_req   (csr_commit_req),
    .seq_hold         (seq_hold),
    .ing_valid_s2     (ing_valid_s2),
    .ing_prev_valid_s2(ing_prev_valid_s2),
    .ing_touch_s2     (ing_touch_s2),
    .ing_commit_s2    (ing_commit_s2),
    .ing_running      (ing_running),
    .ing_missing      (ing_missing),
    .ing_clip_count   (ing_clip_count),
    .ing_dc           (ing_dc)
);
