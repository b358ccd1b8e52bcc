# Register block, k-induction over 12 clocks
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include lcr_csr.v lcr_csr_shadow.v lcr_csr_formal.sv --top lcr_csr_formal
prep -top lcr_csr_formal
memory_map
opt -fast

[files]
include/lcr_defs.vh ../../rtl/include/lcr_defs.vh
include/lcr_regs.vh ../../rtl/include/lcr_regs.vh
../../rtl/lcr_csr.v
../../rtl/lcr_csr_shadow.v
lcr_csr_formal.sv
