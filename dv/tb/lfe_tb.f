-f rtl/lfe.f
+incdir+dv/tb
+incdir+dv/model
-f dv/checkers/lfe_checkers.f
dv/tb/lfe_tb_pkg.sv
dv/tb/lfe_tb_apb.sv
dv/tb/lfe_tb_source.sv
dv/tb/lfe_tb_scoreboard.sv
dv/tb/lfe_tb_compare.sv
dv/tb/lfe_tb.sv
