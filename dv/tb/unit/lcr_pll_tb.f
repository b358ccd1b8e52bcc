-f rtl/lcr.f
+incdir+rtl/include
dv/checkers/lcr_pll_checker.sv
dv/checkers/lcr_pll_bind.sv
dv/tb/unit/lcr_pll_tb.sv
