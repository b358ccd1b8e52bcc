# Output valid rules of lfe_egress, k-induction over 4 clocks. Two would close the
# induction, but the base case must reach the second edge after reset to see a valid beat.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include lfe_egress.v lfe_egress_formal.sv --top lfe_egress_formal
prep -top lfe_egress_formal
opt -fast

[files]
include/lfe_defs.vh ../../rtl/include/lfe_defs.vh
../../rtl/lfe_egress.v
lfe_egress_formal.sv
