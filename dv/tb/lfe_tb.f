-f rtl/lfe.f
+incdir+dv/tb
+incdir+dv/model
dv/checkers/lfe_ingress_checker.sv
dv/checkers/lfe_level_checker.sv
dv/checkers/lfe_timing_checker.sv
dv/checkers/lfe_pol_checker.sv
dv/checkers/lfe_cma_checker.sv
dv/checkers/lfe_egress_checker.sv
dv/checkers/lfe_csr_checker.sv
dv/checkers/lfe_ingress_bind.sv
dv/checkers/lfe_level_bind.sv
dv/checkers/lfe_timing_bind.sv
dv/checkers/lfe_pol_bind.sv
dv/checkers/lfe_cma_bind.sv
dv/checkers/lfe_egress_bind.sv
dv/checkers/lfe_csr_bind.sv
dv/tb/lfe_tb_pkg.sv
dv/tb/lfe_tb_apb.sv
dv/tb/lfe_tb_source.sv
dv/tb/lfe_tb_scoreboard.sv
dv/tb/lfe_tb_compare.sv
dv/tb/lfe_tb.sv
