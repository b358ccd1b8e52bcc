+incdir+rtl/include
dv/checkers/lcr_ingress_checker.sv
dv/checkers/lcr_agc_checker.sv
dv/checkers/lcr_doppler_checker.sv
dv/checkers/lcr_doppler_props.sv
dv/checkers/lcr_nco_rot_checker.sv
dv/checkers/lcr_fll_checker.sv
dv/checkers/lcr_pll_checker.sv
dv/checkers/lcr_decide_checker.sv
dv/checkers/lcr_obuf_checker.sv
dv/checkers/lcr_obuf_props.sv
dv/checkers/lcr_csr_checker.sv
dv/checkers/lcr_csr_props.sv
dv/checkers/lcr_top_checker.sv
dv/checkers/lcr_ingress_bind.sv
dv/checkers/lcr_agc_bind.sv
dv/checkers/lcr_doppler_bind.sv
dv/checkers/lcr_nco_rot_bind.sv
dv/checkers/lcr_fll_bind.sv
dv/checkers/lcr_pll_bind.sv
dv/checkers/lcr_decide_bind.sv
dv/checkers/lcr_obuf_bind.sv
dv/checkers/lcr_obuf_props_bind.sv
dv/checkers/lcr_csr_bind.sv
dv/checkers/lcr_csr_props_bind.sv
dv/checkers/lcr_top_bind.sv
