rtl/smem/nk_smem.v
rtl/smem/nk_smem_amo.v
rtl/smem/nk_smem_arb.v
rtl/smem/nk_smem_bank.v
rtl/smem/nk_smem_home_dec.v
rtl/smem/nk_smem_tport.v
rtl/smem/nk_smem_win_bound.v
rtl/smem/nk_smem_win_local.v
