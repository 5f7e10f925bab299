-f rtl/nk_smem.f
dv/sva/smem/nk_smem_chk.sv
dv/sva/smem/nk_smem_bank_chk.sv
dv/sva/smem/nk_smem_bind.sv
dv/sva/smem/nk_smem_arb_bound_chk.sv
dv/sva/smem/nk_smem_arb_bound_bind.sv
dv/unit/smem/nk_smem_ref_pkg.sv
dv/unit/smem/nk_smem_tb.sv
