// Attaches lcr_pll_checker to every lcr_pll.

bind lcr_pll lcr_pll_checker u_lcr_pll_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pll_valid_s7  (pll_valid_s7),
    .pll_gap_s7    (pll_gap_s7),
    .csr_enable    (csr_enable),
    .csr_reacquire (csr_reacquire),
    .pll_delta     (pll_delta),
    .pll_nu        (pll_nu),
    .pll_state     (pll_state),
    .pll_lock_clear(pll_lock_clear)
);
