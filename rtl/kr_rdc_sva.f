rtl/common/kr_async_fifo_checker.sv
rtl/common/kr_handshake_sync_checker.sv
rtl/common/kr_common_bind.sv
rtl/hif/kr_hif_checker.sv
rtl/hif/kr_hif_reset_checker.sv
rtl/hif/kr_hif_bind.sv
rtl/seq/kr_seq_checker.sv
rtl/seq/kr_seq_bind.sv
rtl/fe/kr_fe_checker.sv
rtl/fe/kr_fe_bind.sv
rtl/det/kr_det_checker.sv
rtl/det/kr_det_core_checker.sv
rtl/det/kr_det_acs_checker.sv
rtl/det/kr_det_bind.sv
-f rtl/ldpc/ldpc_sva.f
rtl/sync/kr_sync_checker.sv
rtl/sync/kr_sync_bind.sv
rtl/ilv/kr_ilv_checker.sv
rtl/ilv/kr_ilv_bind.sv
rtl/ilv/kr_ilv_owner_checker.sv
rtl/ilv/kr_ilv_owner_bind.sv
rtl/sched/kr_sched_checker.sv
rtl/sched/kr_sched_bind.sv
rtl/adapt/kr_adapt_checker.sv
rtl/adapt/kr_adapt_bind.sv
rtl/tr/kr_tr_checker.sv
rtl/tr/kr_tr_bind.sv
rtl/tr/kr_tr_viterbi_stage_checker.sv
rtl/tr/kr_tr_viterbi_checker.sv
rtl/tr/kr_tr_viterbi_bind.sv
