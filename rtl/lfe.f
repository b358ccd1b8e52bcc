+incdir+rtl/include
rtl/lcr_reset_sync.v
rtl/lcr_commit_reg.v
rtl/lfe_ingress.v
rtl/lfe_level.v
rtl/lfe_timing.v
rtl/lfe_pol.v
rtl/lfe_cma.v
rtl/lfe_egress.v
rtl/lfe_csr.v
rtl/lfe_top.v
