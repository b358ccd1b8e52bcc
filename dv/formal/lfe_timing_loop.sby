# Timing loop filter, k-induction over 2 clocks: one to load the harness's copy of the
# code and step limit, one for the step
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include lcr_commit_reg.v lfe_timing_loop.v lfe_timing_loop_formal.sv --top lfe_timing_loop_formal
prep -top lfe_timing_loop_formal
memory_map
opt -fast

[files]
include/lfe_defs.vh ../../rtl/include/lfe_defs.vh
include/lfe_regs.vh ../../rtl/include/lfe_regs.vh
../../rtl/lcr_commit_reg.v
../../rtl/lfe_timing_loop.v
lfe_timing_loop_formal.sv
