# Output buffer, bounded at 20 clocks from reset because the beats held inside are
# not visible at the ports, so induction cannot close
[options]
mode bmc
depth 20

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
