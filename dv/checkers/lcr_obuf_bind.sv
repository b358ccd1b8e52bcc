// Attach lcr_obuf_checker to every lcr_obuf
bind lcr_obuf lcr_obuf_checker #(
    .LANES(LANES)
) u_obuf_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .dec_valid_s7 (dec_valid_s7),
    .dec_data_s7  (dec_data_s7),
    .dec_user_s7  (dec_user_s7),
    .csr_ovf_clear(csr_ovf_clear),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tuser (m_axis_tuser),
    .dec_drop     (dec_drop),
    .dec_overflow (dec_overflow),
    .obuf_count   (obuf_count)
);
