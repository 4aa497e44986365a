-f rtl/csr/csr_chk.f
-f rtl/sched/sched_chk.f
-f rtl/dma/dma_chk.f
-f rtl/cons/cons_chk.f
-f rtl/enc/enc_chk.f
-f rtl/rrec/rrec_chk.f
-f rtl/sc/engine_chk.f
-f rtl/cpl/cpl_chk.f
-f rtl/common/common_chk.f
