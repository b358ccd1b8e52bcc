+incdir+rtl/include
rtl/lcr_reset_sync.v
rtl/lcr_sync_2ff.v
rtl/lcr_commit_reg.v
rtl/lcr_gain_rom.v
rtl/lcr_log2_rom.v
rtl/lcr_sincos_rom.v
rtl/lcr_tanh_rom.v
rtl/lcr_ingress.v
rtl/lcr_agc.v
rtl/lcr_doppler.v
rtl/lcr_lane_phase.v
rtl/lcr_rotator.v
rtl/lcr_nco_rot.v
rtl/lcr_fll_pair.v
rtl/lcr_fll_cordic.v
rtl/lcr_fll_group.v
rtl/lcr_fll_window.v
rtl/lcr_fll_gate.v
rtl/lcr_fll.v
rtl/lcr_pll_det.v
rtl/lcr_pll_comp.v
rtl/lcr_carry_save.v
rtl/lcr_pll_digits.v
rtl/lcr_pll_rows.v
rtl/lcr_pll_branch.v
rtl/lcr_pll_loop.v
rtl/lcr_pll_seq.v
rtl/lcr_pll_error.v
rtl/lcr_pll_filter.v
rtl/lcr_pll.v
rtl/lcr_lock_compare.v
rtl/lcr_lockdet.v
rtl/lcr_obuf.v
rtl/lcr_decide.v
rtl/lcr_csr_shadow.v
rtl/lcr_csr.v
rtl/lcr_top.v
