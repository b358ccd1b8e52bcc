# Output buffer, k-induction over 6 clocks: the five-clock progress window and one more
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include lcr_obuf.v lcr_obuf_formal.sv --top lcr_obuf_formal
prep -top lcr_obuf_formal
memory_map
opt -fast

[files]
include/lcr_defs.vh ../../rtl/include/lcr_defs.vh
../../rtl/lcr_obuf.v
lcr_obuf_formal.sv
