rtl/part/nk_part.v
rtl/part/nk_part_axil.v
rtl/part/nk_part_barrier.v
rtl/part/nk_part_commit.v
rtl/part/nk_part_ep.v
rtl/part/nk_part_errlog.v
rtl/part/nk_part_regs.v
rtl/part/nk_part_timer.v
