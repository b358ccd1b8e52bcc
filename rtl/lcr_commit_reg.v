// Active copy of a group of shadow fields. The copy loads as the commit marker passes.
// A stage that acts in the marker's own clock reads used, which is the shadow value in
// that clock, and a later stage reads active.

module lcr_commit_reg #(
    parameter integer WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input                  clk,
    input                  rst_n,
    input                  commit,
    input      [WIDTH-1:0] shadow,
    output reg [WIDTH-1:0] active,
    output     [WIDTH-1:0] used
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= RESET_VALUE;
    end else if (commit) begin
      active <= shadow;
    end
  end

  assign used = commit ? shadow : active;

endmodule
