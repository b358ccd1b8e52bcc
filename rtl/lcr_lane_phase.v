// Table index of one lane, theta_m + k f_m rounded to 10 bits.
//
// The lane number k is written in non-adjacent form, so k f_m takes one pair of rows
// (the frequency in carry-save form) per non-zero digit, at most one digit in two. A
// subtracted row is the inverted row plus one. Those ones go into the clear low bits of
// the leading digit's carry row, which is always added. A tree of 4:2 compressors
// reduces the rows to two, and a single adder gives the index bits.

module lcr_lane_phase #(
    parameter LANE = 0
) (
    input  wire [31:0] base,
    input  wire [31:0] delta,
    /* verilator lint_off UNUSEDSIGNAL */
    // Lane 0 has no frequency rows.
    input  wire [31:0] freq_save,
    input  wire [31:0] freq_carry,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 9:0] index
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = LCR_PHASE_W;
  localparam integer IDX_LSB = LCR_PHASE_W - LCR_TRIG_IDX_W;

  // digit of a value at a position, in non-adjacent form
  function integer naf_digit;
    input integer value;
    input integer position;
    integer rest;
    integer digit;
    integer step;
    begin
      rest = value;
      naf_digit = 0;
      for (step = 0; step <= position; step = step + 1) begin
        if ((rest & 1) != 0) digit = 2 - (rest & 3);
        else digit = 0;
        naf_digit = digit;
        rest = (rest - digit) >>> 1;
      end
    end
  endfunction

  function integer nonzero_count;
    input integer value;
    integer position;
    begin
      nonzero_count = 0;
      for (position = 0; position < W; position = position + 1)
      if (naf_digit(value, position) != 0) nonzero_count = nonzero_count + 1;
    end
  endfunction

  // position of the n-th non-zero digit
  function integer nonzero_position;
    input integer value;
    input integer n;
    integer position;
    integer seen;
    begin
      nonzero_position = 0;
      seen = 0;
      for (position = 0; position < W; position = position + 1) begin
        if (naf_digit(value, position) != 0) begin
          if (seen == n) nonzero_position = position;
          seen = seen + 1;
        end
      end
    end
  endfunction

  function integer negative_count;
    input integer value;
    integer position;
    begin
      negative_count = 0;
      for (position = 0; position < W; position = position + 1)
      if (naf_digit(value, position) < 0) negative_count = negative_count + 1;
    end
  endfunction

  localparam integer TERMS = nonzero_count(LANE);
  localparam integer INPUT_ROWS = 2 + 2 * TERMS;

  // rows left after a number of levels
  // Every level turns groups of four rows into two and passes the rest on. The row count
  // starts even and stays even, so no level is ever left with three rows.
  function integer rows_at;
    input integer rows;
    input integer level;
    integer step;
    begin
      rows_at = rows;
      for (step = 0; step < level; step = step + 1)
      if (rows_at > 2) rows_at = 2 * (rows_at / 4) + rows_at % 4;
    end
  endfunction

  function integer level_count;
    input integer rows;
    begin
      level_count = 0;
      while (rows_at(rows, level_count) > 2) level_count = level_count + 1;
    end
  endfunction

  localparam integer LEVELS = level_count(INPUT_ROWS);

  // One for each subtracted row. The leading digit at position p has bits p..0 of its
  // carry row clear, and fewer than 2^p rows are subtracted.
  localparam [W-1:0] CORRECTION = 2 * negative_count(LANE);

  genvar level;
  genvar term;
  genvar group;
  genvar row;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [W*rows_at(INPUT_ROWS, level)-1:0] rows;

      if (level == 0) begin : g_input
        assign rows[0*W+:W] = base;
        assign rows[1*W+:W] = delta;

        for (term = 0; term < TERMS; term = term + 1) begin : g_term
          localparam integer SHIFT = nonzero_position(LANE, term);
          localparam integer DIGIT = naf_digit(LANE, SHIFT);

          wire [W-1:0] save_row = freq_save << SHIFT;
          wire [W-1:0] carry_row = freq_carry << SHIFT;

          if (DIGIT < 0) begin : g_subtract
            assign rows[(2+2*term)*W+:W] = ~save_row;
            assign rows[(3+2*term)*W+:W] = ~carry_row;
          end else if (term == TERMS - 1) begin : g_leading
            assign rows[(2+2*term)*W+:W] = save_row;
            assign rows[(3+2*term)*W+:W] = carry_row | CORRECTION;
          end else begin : g_add
            assign rows[(2+2*term)*W+:W] = save_row;
            assign rows[(3+2*term)*W+:W] = carry_row;
          end
        end
      end else begin : g_reduce
        localparam integer ROWS_IN = rows_at(INPUT_ROWS, level - 1);
        localparam integer GROUPS = ROWS_IN / 4;
        localparam integer LEFT = ROWS_IN - 4 * GROUPS;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_compressor
          wire [W-1:0] a = g_level[level-1].rows[(4*group)*W+:W];
          wire [W-1:0] b = g_level[level-1].rows[(4*group+1)*W+:W];
          wire [W-1:0] c = g_level[level-1].rows[(4*group+2)*W+:W];
          wire [W-1:0] d = g_level[level-1].rows[(4*group+3)*W+:W];
          wire [W-1:0] ab = a ^ b;
          wire [W-1:0] parity = ab ^ c ^ d;

          // The lateral carry depends on a, b and c only, so it never ripples.
          wire [W-2:0] lateral = (ab[W-2:0] & c[W-2:0]) | (~ab[W-2:0] & a[W-2:0]);
          wire [W-1:0] carry_in = {lateral, 1'b0};
          wire [W-2:0] carry = (parity[W-2:0] & carry_in[W-2:0]) | (~parity[W-2:0] & d[W-2:0]);

          assign rows[(2*group)*W+:W]   = parity ^ carry_in;
          assign rows[(2*group+1)*W+:W] = {carry, 1'b0};
        end

        for (row = 0; row < LEFT; row = row + 1) begin : g_pass
          assign rows[(2*GROUPS+row)*W+:W] = g_level[level-1].rows[(4*GROUPS+row)*W+:W];
        end
      end
    end
  endgenerate

  // final carry-propagate add
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below the index only contribute their carry.
  wire [W-1:0] total = g_level[LEVELS].rows[0+:W] + g_level[LEVELS].rows[W+:W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign index = total[W-1:IDX_LSB];

endmodule
