// Attach the level checker to every lfe_level instance

bind lfe_level lfe_level_checker #(
    .LANES(LANES)
) u_level_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ing_valid_s2    (ing_valid_s2),
    .seq_state       (seq_state),
    .lvl_settled     (lvl_settled),
    .lvl_fade        (lvl_fade),
    .lvl_log         (lvl_log),
    .lvl_norm_mant   (lvl_norm_mant),
    .lvl_norm_exp    (lvl_norm_exp),
    .lvl_tap0        (lvl_tap0),
    .lvl_pow_valid_s5(lvl_pow_valid_s5),
    .lvl_pow_on_s5   (lvl_pow_on_s5),
    .lvl_pow_mid_s5  (lvl_pow_mid_s5),
    .average_x       (average_x),
    .average_y       (average_y),
    .fade_ref_valid  (fade_ref_valid)
);
