-f rtl/nk_core.f
dv/sva/core/nk_core_chk.sv
dv/sva/core/nk_core_lsu_chk.sv
dv/sva/core/nk_core_bind.sv
dv/unit/core/nk_core_tb.sv
