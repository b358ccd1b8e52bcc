// Reduces ROWS rows of WIDTH bits to LEFT rows with levels of 3:2 counters. Each level
// takes its rows three at a time and passes the one or two left over to the next, and it
// stops at the first level with LEFT rows or fewer, so the rows left add to the sum of
// the rows modulo 2^WIDTH. Bits that are constant in every row are left for synthesis to
// fold.

module lcr_carry_save (
    rows,
    reduced
);

  parameter ROWS = 3;
  parameter WIDTH = 8;
  parameter LEFT = 2;

  // rows after a number of levels
  function integer rows_after;
    input integer levels;
    integer level;
    begin
      rows_after = ROWS;
      for (level = 0; level < levels; level = level + 1) begin
        rows_after = rows_after - rows_after / 3;
      end
    end
  endfunction

  function integer level_count;
    input integer first;
    integer left;
    begin
      level_count = 0;
      for (left = first; left > LEFT; left = left - left / 3) begin
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_count(ROWS);
  localparam integer LAST_ROWS = rows_after(LEVELS);

  input [ROWS*WIDTH-1:0] rows;
  output [LEFT*WIDTH-1:0] reduced;

  // Row r of level l sits at stage[(l ROWS + r) WIDTH +: WIDTH]. Rows past the count of
  // their level are tied to zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(LEVELS+1)*ROWS*WIDTH-1:0] stage;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stage[ROWS*WIDTH-1:0] = rows;

  genvar level;
  genvar row;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam integer IN = level * ROWS * WIDTH;
        localparam integer OUT = (level + 1) * ROWS * WIDTH;
        localparam integer GROUPS = rows_after(level) / 3;

        if (row < 2 * GROUPS && row % 2 == 0) begin : g_count
          wire [WIDTH-1:0] a = stage[IN+(3*(row/2))*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = stage[IN+(3*(row/2)+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = stage[IN+(3*(row/2)+2)*WIDTH+:WIDTH];
          /* verilator lint_off UNUSEDSIGNAL */
          wire [WIDTH-1:0] majority = (a & b) | (a & c) | (b & c);
          /* verilator lint_on UNUSEDSIGNAL */

          assign stage[OUT+row*WIDTH+:WIDTH] = a ^ b ^ c;
          assign stage[OUT+(row+1)*WIDTH+:WIDTH] = {majority[WIDTH-2:0], 1'b0};
        end else if (row >= 2 * GROUPS && row < rows_after(level + 1)) begin : g_pass
          assign stage[OUT+row*WIDTH+:WIDTH] = stage[IN+(row+GROUPS)*WIDTH+:WIDTH];
        end else if (row >= rows_after(level + 1)) begin : g_unused
          assign stage[OUT+row*WIDTH+:WIDTH] = {WIDTH{1'b0}};
        end
      end
    end
  endgenerate

  localparam integer LAST = LEVELS * ROWS * WIDTH;

  generate
    if (LAST_ROWS >= LEFT) begin : g_full
      assign reduced = stage[LAST+:LEFT*WIDTH];
    end else begin : g_short
      assign reduced = {{((LEFT - LAST_ROWS) * WIDTH) {1'b0}}, stage[LAST+:LAST_ROWS*WIDTH]};
    end
  endgenerate

endmodule
