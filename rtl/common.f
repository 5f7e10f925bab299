+incdir+rtl/include
rtl/common/nk_rst_sync.v
rtl/common/nk_sync.v
rtl/common/nk_clk_gate.v
rtl/common/nk_clk_sel.v
rtl/common/nk_ram_sp.v
rtl/common/nk_ram_1r1w.v
rtl/common/nk_macro_sp.v
rtl/common/nk_macro_1r1w.v
rtl/common/nk_win_check.v
rtl/common/nk_ep_buf.v
