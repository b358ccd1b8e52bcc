// Attach the butterfly checker to every lfe_pol instance

bind lfe_pol lfe_pol_checker #(
    .LANES(LANES)
) u_pol_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_valid_s2     (ing_valid_s2),
    .ing_prev_valid_s2(ing_prev_valid_s2),
    .ing_touch_s2     (ing_touch_s2),
    .ing_smp_s2       (ing_smp_s2),
    .cma_taps         (cma_taps),
    .pol_valid_s5     (pol_valid_s5),
    .pol_prev_valid_s5(pol_prev_valid_s5),
    .pol_touch_s5     (pol_touch_s5),
    .pol_zx_s5        (pol_zx_s5),
    .pol_zy_s5        (pol_zy_s5),
    .pol_sat_x        (pol_sat_x),
    .pol_sat_y        (pol_sat_y)
);
