rtl/vec/nk_vlsu.v
rtl/vec/nk_vlsu_check.v
rtl/vec/nk_vlsu_pack.v
rtl/vec/nk_vlsu_remote.v
rtl/vec/nk_vseq.v
rtl/vec/nk_vseq_decode.v
rtl/vec/nk_vseq_head.v
rtl/vec/nk_vseq_issue.v
rtl/vec/nk_vseq_legal.v
rtl/vec/nk_vseq_port.v
rtl/vec/nk_vseq_score.v
rtl/vec/nk_vseq_step.v
rtl/vec/nk_vseq_vset.v
