// Attach lcr_obuf_props to every lcr_obuf
bind lcr_obuf lcr_obuf_props #(
    .LANES(LANES)
) u_obuf_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .dec_valid_s7 (dec_valid_s7),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tkeep (m_axis_tkeep),
    .obuf_count   (obuf_count)
);
