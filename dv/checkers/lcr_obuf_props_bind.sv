// Attach lcr_obuf_props to every lcr_obuf
bind lcr_obuf lcr_obuf_props #(
    .LANES(LANES)
) u_obuf_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .dec_valid_s7    (dec_valid_s7),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tkeep    (m_axis_tkeep),
    .dec_data_s7     (dec_data_s7),
    .dec_user_s7     (dec_user_s7),
    .obuf_count      (obuf_count),
    .obuf_rd_ptr     (obuf_rd_ptr),
    .obuf_hold_one   (obuf_hold_one),
    .obuf_gap_pending(obuf_gap_pending),
    .obuf_mem        (obuf_mem)
);
