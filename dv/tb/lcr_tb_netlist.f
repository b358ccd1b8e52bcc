+incdir+dv/tb
dv/tb/lcr_tb_pkg.sv
dv/tb/lcr_tb_apb.sv
dv/tb/lcr_tb_source.sv
dv/tb/lcr_tb_sink.sv
dv/tb/lcr_tb_scoreboard.sv
dv/tb/lcr_tb_compare.sv
dv/tb/lcr_tb_netlist_dut.sv
dv/tb/lcr_tb.sv
