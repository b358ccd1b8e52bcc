# Doppler segment queue, k-induction over 1 clock
[options]
mode prove
depth 1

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
