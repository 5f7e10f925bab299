rtl/lhm/nk_lhm.v
rtl/lhm/nk_lhm_regs.v
rtl/lhm/nk_lhm_repo.v
rtl/lhm/nk_lhm_sched.v
rtl/lhm/nk_lhm_seq.v
rtl/lhm/nk_lhm_map.v
rtl/lhm/nk_lhm_hist.v
rtl/lhm/nk_lhm_ep.v
