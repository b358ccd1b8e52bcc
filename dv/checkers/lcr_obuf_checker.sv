// Bound checker for lcr_obuf
module lcr_obuf_checker #(
    parameter int LANES = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dec_valid_s7,
    input logic [    5*LANES-1:0] dec_data_s7,
    input logic [      LANES+7:0] dec_user_s7,
    input logic                   csr_ovf_clear,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [   10*LANES-1:0] m_axis_tdata,
    input logic [ 10*LANES/8-1:0] m_axis_tkeep,
    input logic [2*(LANES+8)-1:0] m_axis_tuser,
    input logic                   dec_drop,
    input logic                   dec_overflow,
    input logic [            3:0] obuf_count
);

  // disable iff reads rst_n as a plain signal next to the design's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int BEAT_W = 5 * LANES;
  localparam int USER_W = LANES + 8;
  localparam int KEEP_W = BEAT_W / 8;
  localparam int GAP_OUT = LANES + 5;
  localparam logic [4:0] DEPTH = 5'd8;

  // Reference queue, twice as deep as the buffer so that a lost or extra beat in the
  // design shows up as a mismatch instead of wrapping.
  logic [BEAT_W-1:0] ref_data[16];
  logic [USER_W-1:0] ref_user[16];
  logic [4:0] ref_in;
  logic [4:0] ref_out;
  logic ref_gap;

  wire [4:0] ref_level = ref_in - ref_out;
  wire shown_two = m_axis_tkeep[2*KEEP_W-1];
  wire take = m_axis_tvalid && m_axis_tready;
  wire [4:0] ref_pop = take ? (shown_two ? 5'd2 : 5'd1) : 5'd0;
  wire ref_drop = dec_valid_s7 && ref_level == DEPTH && !take;
  wire ref_push = dec_valid_s7 && !ref_drop;
  wire [3:0] head = ref_out[3:0];
  wire [3:0] second = head + 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_in  <= '0;
      ref_out <= '0;
      ref_gap <= 1'b0;
    end else begin
      if (ref_push) begin
        ref_data[ref_in[3:0]] <= dec_data_s7;
        ref_user[ref_in[3:0]] <= dec_user_s7 | (USER_W'(ref_gap) << GAP_OUT);
        ref_in <= ref_in + 5'd1;
      end
      ref_out <= ref_out + ref_pop;
      if (ref_drop) ref_gap <= 1'b1;
      else if (ref_push) ref_gap <= 1'b0;
    end
  end

  // A property that looks back or ahead is held off until the second edge after a reset,
  // because a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_count <= 4'd8);
  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_count == ref_level[3:0] && !ref_level[4]);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (obuf_count != 4'd0));

  // port shape
  a_keep_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tkeep[KEEP_W-1:0] == {KEEP_W{m_axis_tvalid}});
  a_keep_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tkeep[2*KEEP_W-1:KEEP_W] == {KEEP_W{shown_two}});
  a_two_held :
  assert property (@(posedge clk) disable iff (!rst_n) shown_two |-> obuf_count >= 4'd2);
  a_empty_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    !m_axis_tvalid |-> m_axis_tdata[BEAT_W-1:0] == '0 && m_axis_tuser[USER_W-1:0] == '0);
  a_empty_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    !shown_two |-> m_axis_tdata[2*BEAT_W-1:BEAT_W] == '0 && m_axis_tuser[2*USER_W-1:USER_W] == '0);

  // One beat with more held is shown only while a stall that began with one beat lasts.
  a_one_of_many :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && (m_axis_tvalid && !shown_two && obuf_count >= 4'd2) |-> $past(
      m_axis_tvalid && !m_axis_tready
  ));

  // AXI4-Stream stability
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axis_tvalid && !m_axis_tready) ##1 armed |->
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tkeep
  ));

  // order and content
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> m_axis_tdata[BEAT_W-1:0] == ref_data[head]
                      && m_axis_tuser[USER_W-1:0] == ref_user[head]);
  a_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    shown_two |-> m_axis_tdata[2*BEAT_W-1:BEAT_W] == ref_data[second]
                  && m_axis_tuser[2*USER_W-1:USER_W] == ref_user[second]);

  // drops
  a_drop_ref :
  assert property (@(posedge clk) disable iff (!rst_n) ref_drop ##1 armed |-> dec_drop);
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!(dec_valid_s7 && obuf_count == 4'd8 && !take)) ##1 armed |-> !dec_drop);
  a_ovf_set :
  assert property (@(posedge clk) disable iff (!rst_n) dec_drop |-> dec_overflow);
  a_ovf_rise :
  assert property (@(posedge clk) disable iff (!rst_n) armed && $rose(dec_overflow) |-> dec_drop);
  a_ovf_fall :
  assert property (@(posedge clk) disable iff (!rst_n) armed && ($fell(
      dec_overflow
  )) |-> $past(
      csr_ovf_clear
  ));
  a_ovf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_overflow && !csr_ovf_clear) ##1 armed |-> dec_overflow);

  // base latency: with the sink ready the buffer holds at most one beat
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_axis_tready && obuf_count <= 4'd1) ##1 armed |-> obuf_count <= 4'd1);

endmodule
