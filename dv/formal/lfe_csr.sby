# looper-FE register block, k-induction over 12 clocks
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include lfe_csr.v lfe_csr_shadow.v lfe_csr_formal.sv --top lfe_csr_formal
prep -top lfe_csr_formal
memory_map
opt -fast

[files]
include/lfe_defs.vh ../../rtl/include/lfe_defs.vh
include/lfe_regs.vh ../../rtl/include/lfe_regs.vh
../../rtl/lfe_csr.v
../../rtl/lfe_csr_shadow.v
lfe_csr_formal.sv
