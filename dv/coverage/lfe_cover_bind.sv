// Attach the cover points to every lfe_top instance

bind lfe_top lfe_cover u_cover (
    .clk            (clk),
    .core_rst_n     (core_rst_n),
    .csr_enable     (csr_enable),
    .csr_reacquire  (csr_reacquire),
    .seq_state      (seq_state),
    .seq_valid      (u_timing.tim_valid_s6),
    .seq_unlock_done(u_timing.u_seq.unlock_done),
    .seq_hold_pass  (u_timing.u_seq.hold_pass),
    .lvl_fade       (lvl_fade),
    .max_step       (u_timing.u_loop.max_step),
    .tim_code       (tim_code),
    .cma_mode       (cma_mode),
    .cma_singular   (cma_singular),
    .cma_gate_open  (cma_gate_open),
    .csr_count      (u_csr.count)
);
