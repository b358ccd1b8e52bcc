# Doppler segment queue, bounded at 20 clocks from reset because the queued segments are
# not visible at the ports, so induction cannot close
[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I include lcr_doppler.v lcr_doppler_formal.sv --top lcr_doppler_formal
prep -top lcr_doppler_formal
memory_map
opt -fast

[files]
include/lcr_defs.vh ../../rtl/include/lcr_defs.vh
../../rtl/lcr_doppler.v
lcr_doppler_formal.sv
