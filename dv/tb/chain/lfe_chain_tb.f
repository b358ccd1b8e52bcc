-f dv/checkers/lcr_checkers.f
+incdir+rtl/include
+incdir+dv/tb/chain
dv/tb/chain/lfe_chain_pkg.sv
dv/tb/chain/lfe_chain_apb.sv
dv/tb/chain/lfe_chain_cr.sv
dv/tb/chain/lfe_chain_tb.sv
