+incdir+rtl/include
rtl/lcr_reset_sync.v
rtl/lcr_commit_reg.v
rtl/lcr_log2_rom.v
rtl/lcr_gain_rom.v
rtl/lfe_ingress.v
rtl/lfe_level.v
rtl/lfe_timing_ted.v
rtl/lfe_timing_gain.v
rtl/lfe_timing_loop.v
rtl/lfe_timing_lock.v
rtl/lfe_timing_seq.v
rtl/lfe_timing.v
rtl/lfe_pol_lane.v
rtl/lfe_pol.v
rtl/lfe_cma_input.v
rtl/lfe_cma_row.v
rtl/lfe_cma_ref.v
rtl/lfe_cma_sep.v
rtl/lfe_cma_sing.v
rtl/lfe_cma_conv.v
rtl/lfe_cma.v
rtl/lfe_egress.v
rtl/lfe_csr_shadow.v
rtl/lfe_csr.v
rtl/lfe_top.v
