// Eight-beat output buffer behind the two-beat-wide m_axis port. It is a ring of registers
// with a read pointer and a count. The port shows the oldest beat low and, while two or
// more are held, the next beat high, and a transfer takes whatever is shown, so after a
// stall the buffer drains two beats per clock. A beat that meets a full buffer with
// nothing leaving is dropped and the next written beat carries gap_out.

module lcr_obuf #(
    parameter integer LANES = 32
) (
    input wire clk,
    input wire rst_n,

    input wire               dec_valid_s7,
    input wire [5*LANES-1:0] dec_data_s7,
    input wire [  LANES+7:0] dec_user_s7,
    input wire               csr_ovf_clear,

    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire [   10*LANES-1:0] m_axis_tdata,
    output wire [ 10*LANES/8-1:0] m_axis_tkeep,
    output wire [2*(LANES+8)-1:0] m_axis_tuser,

    output reg dec_drop,
    output reg dec_overflow
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = (1 + LCR_SOFT_W) * LANES;
  localparam integer USER_W = LANES + LCR_TU_STATUS_W;
  localparam integer ENTRY_W = BEAT_W + USER_W;
  localparam integer KEEP_W = BEAT_W / 8;
  localparam integer DEPTH = LCR_OBUF_DEPTH;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = LCR_OBUF_CNT_W;
  localparam integer GAP_OUT = LANES + LCR_TU_GAP_OUT;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];

  reg [CNT_W-1:0] obuf_count;
  reg [PTR_W-1:0] obuf_rd_ptr;
  reg obuf_hold_one;
  reg obuf_gap_pending;
  reg [ENTRY_W-1:0] obuf_mem[0:DEPTH-1];

  // presented beats
  // A stall that began with one beat shown keeps showing one, even if a second beat
  // arrives meanwhile, because TKEEP and TDATA must not change before the transfer.
  wire obuf_two = (|obuf_count[CNT_W-1:1]) && !obuf_hold_one;
  wire obuf_take = m_axis_tvalid && m_axis_tready;
  wire [1:0] obuf_pop = obuf_take ? (obuf_two ? 2'd2 : 2'd1) : 2'd0;

  // write or drop
  wire obuf_full = obuf_count == CNT_FULL;
  wire obuf_drop = dec_valid_s7 && obuf_full && !obuf_take;
  wire obuf_write = dec_valid_s7 && !obuf_drop;
  wire [PTR_W-1:0] obuf_wr_ptr = obuf_rd_ptr + obuf_count[PTR_W-1:0];

  wire [USER_W-1:0] user_in = {
    dec_user_s7[USER_W-1:GAP_OUT+1],
    dec_user_s7[GAP_OUT] | obuf_gap_pending,
    dec_user_s7[GAP_OUT-1:0]
  };

  // When full, the write pointer equals the read pointer, and a write happens only if the
  // oldest beat leaves in the same clock. The storage has no reset because the port masks
  // every entry outside the count.
  always @(posedge clk) begin
    if (obuf_write) obuf_mem[obuf_wr_ptr] <= {user_in, dec_data_s7};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_count    <= {CNT_W{1'b0}};
      obuf_rd_ptr   <= {PTR_W{1'b0}};
      obuf_hold_one <= 1'b0;
    end else begin
      obuf_count    <= obuf_count + {{(CNT_W - 1) {1'b0}}, obuf_write} - {{(CNT_W - 2) {1'b0}}, obuf_pop};
      obuf_rd_ptr <= obuf_rd_ptr + {{(PTR_W - 2) {1'b0}}, obuf_pop};
      obuf_hold_one <= m_axis_tvalid && !m_axis_tready && !obuf_two;
    end
  end

  // drop status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obuf_gap_pending <= 1'b0;
      dec_drop         <= 1'b0;
      dec_overflow     <= 1'b0;
    end else begin
      if (obuf_drop) obuf_gap_pending <= 1'b1;
      else if (obuf_write) obuf_gap_pending <= 1'b0;
      dec_drop     <= obuf_drop;
      dec_overflow <= obuf_drop || (dec_overflow && !csr_ovf_clear);
    end
  end

  // port
  wire [  PTR_W-1:0] next_ptr = obuf_rd_ptr + 1'b1;
  wire [ENTRY_W-1:0] low = m_axis_tvalid ? obuf_mem[obuf_rd_ptr] : {ENTRY_W{1'b0}};
  wire [ENTRY_W-1:0] high = obuf_two ? obuf_mem[next_ptr] : {ENTRY_W{1'b0}};

  assign m_axis_tvalid = |obuf_count;
  assign m_axis_tdata  = {high[BEAT_W-1:0], low[BEAT_W-1:0]};
  assign m_axis_tuser  = {high[ENTRY_W-1:BEAT_W], low[ENTRY_W-1:BEAT_W]};
  assign m_axis_tkeep  = {{KEEP_W{obuf_two}}, {KEEP_W{m_axis_tvalid}}};

endmodule
