rtl/core/nk_core.v
rtl/core/nk_core_alu.v
rtl/core/nk_core_csr.v
rtl/core/nk_core_commit.v
rtl/core/nk_core_decode.v
rtl/core/nk_core_div.v
rtl/core/nk_core_ex.v
rtl/core/nk_core_fetch.v
rtl/core/nk_core_icache.v
rtl/core/nk_core_lsu.v
rtl/core/nk_core_mul.v
rtl/core/nk_core_pmp.v
rtl/core/nk_core_regfile.v
