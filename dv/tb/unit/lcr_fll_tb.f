+incdir+rtl/include
rtl/lcr_commit_reg.v
rtl/lcr_fll_pair.v
rtl/lcr_fll_cordic.v
rtl/lcr_fll_group.v
rtl/lcr_fll_window.v
rtl/lcr_fll_gate.v
rtl/lcr_fll.v
dv/tb/unit/lcr_fll_tb.sv
dv/checkers/lcr_fll_checker.sv
dv/checkers/lcr_fll_bind.sv
