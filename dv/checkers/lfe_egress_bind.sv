// Attach lfe_egress_checker to every lfe_egress
bind lfe_egress lfe_egress_checker #(
    .LANES(LANES)
) u_egress_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pol_valid_s5   (pol_valid_s5),
    .pol_touch_s5   (pol_touch_s5),
    .pol_zx_s5      (pol_zx_s5),
    .pol_zy_s5      (pol_zy_s5),
    .csr_enable     (csr_enable),
    .cma_mode       (cma_mode),
    .cma_gate_open  (cma_gate_open),
    .m_axis_x_tvalid(m_axis_x_tvalid),
    .m_axis_x_tdata (m_axis_x_tdata),
    .m_axis_y_tvalid(m_axis_y_tvalid),
    .m_axis_y_tdata (m_axis_y_tdata)
);
