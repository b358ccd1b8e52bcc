// Formal harness for lfe_egress at two lanes

module lfe_egress_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        pol_valid_s5,
    input logic        pol_touch_s5,
    input logic [31:0] pol_zx_s5,
    input logic [31:0] pol_zy_s5,
    input logic        csr_enable,
    input logic [ 1:0] cma_mode,
    input logic        cma_gate_open
);

  localparam int LANES = 2;
  localparam logic [1:0] MODE_SINGLE = 2'd0;

  logic                m_axis_x_tvalid;
  logic [16*LANES-1:0] m_axis_x_tdata;
  logic                m_axis_y_tvalid;
  logic [16*LANES-1:0] m_axis_y_tdata;

  lfe_egress #(
      .LANES(LANES)
  ) dut (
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

  // inputs of the last clock
  logic                armed;
  logic                last_enable;
  logic                last_valid;
  logic                last_touch;
  logic                last_gate;
  logic [         1:0] last_mode;
  logic [16*LANES-1:0] last_zx;
  logic [16*LANES-1:0] last_zy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    last_enable <= csr_enable;
    last_valid <= pol_valid_s5;
    last_touch <= pol_touch_s5;
    last_gate <= cma_gate_open;
    last_mode <= cma_mode;
    last_zx <= pol_zx_s5;
    last_zy <= pol_zy_s5;
  end

  wire last_beat = last_enable && last_valid && !last_touch && last_gate;
  wire last_single = last_mode == MODE_SINGLE;

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (!started) assume (!rst_n);

    // nothing valid in reset or on the first edge after it
    if (!rst_n || !armed) begin
      assert (!m_axis_x_tvalid);
      assert (!m_axis_y_tvalid);
    end

    if (rst_n && armed) begin
      // each condition of a valid beat on its own
      if (m_axis_x_tvalid) begin
        assert (last_enable);
        assert (last_valid && !last_touch);
        assert (last_gate);
      end

      // and together they make one
      assert (m_axis_x_tvalid == last_beat);
      assert (m_axis_y_tvalid == (last_beat && !last_single));

      // Y only beside X, never in SINGLE
      if (m_axis_y_tvalid) assert (m_axis_x_tvalid);
      if (last_single) assert (!m_axis_y_tvalid);

      // the data of a valid beat is the butterfly output of the clock before
      if (m_axis_x_tvalid) assert (m_axis_x_tdata == last_zx);
      if (m_axis_y_tvalid) assert (m_axis_y_tdata == last_zy);
    end
  end
`endif

endmodule
