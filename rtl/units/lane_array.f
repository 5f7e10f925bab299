rtl/vec/nk_lane.v
rtl/vec/nk_lane_accbuf.v
rtl/vec/nk_lane_add.v
rtl/vec/nk_lane_alu.v
rtl/vec/nk_lane_alu_prep.v
rtl/vec/nk_lane_alu_result.v
rtl/vec/nk_lane_arb.v
rtl/vec/nk_lane_array.v
rtl/vec/nk_lane_div.v
rtl/vec/nk_lane_fifo.v
rtl/vec/nk_lane_issue.v
rtl/vec/nk_lane_lsw.v
rtl/vec/nk_lane_mac.v
rtl/vec/nk_lane_mul.v
rtl/vec/nk_lane_rdq.v
rtl/vec/nk_lane_shift.v
rtl/vec/nk_lane_stage.v
rtl/vec/nk_lane_test.v
rtl/vec/nk_lane_vrf.v
rtl/vec/nk_lane_wrq.v
rtl/vec/nk_xlane.v
rtl/vec/nk_xlane_copy.v
rtl/vec/nk_xlane_done.v
rtl/vec/nk_xlane_eng.v
rtl/vec/nk_xlane_finish.v
rtl/vec/nk_xlane_gather.v
rtl/vec/nk_xlane_range.v
rtl/vec/nk_xlane_redop.v
rtl/vec/nk_xlane_skid.v
rtl/vec/nk_xlane_spare.v
