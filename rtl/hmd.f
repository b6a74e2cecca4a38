// Hamadan-MIMO RTL
// One file a line, relative to the repository root. The Makefile skips a
// listed file that does not exist yet.
+incdir+rtl

// Primitives
rtl/hmd_ram_sp.v
rtl/hmd_ram_1r1w.v
rtl/hmd_skid.v
rtl/hmd_fifo.v
rtl/hmd_cmul.v
rtl/hmd_add_tree.v

// Weight build
rtl/hmd_recip.v
rtl/hmd_wbuf_sum.v
rtl/hmd_wbuf.v
rtl/hmd_gram_round.v
rtl/hmd_gram_array.v
rtl/hmd_gram_stage.v
rtl/hmd_gram_acc.v
rtl/hmd_gram_bfp.v
rtl/hmd_gram.v
rtl/hmd_chol_sat.v
rtl/hmd_chol_lscale.v
rtl/hmd_chol_wscale.v
rtl/hmd_chol_cmul.v
rtl/hmd_chol_store.v
rtl/hmd_chol_sort.v
rtl/hmd_chol_rows.v
rtl/hmd_chol_fact.v
rtl/hmd_chol_wout.v
rtl/hmd_chol_subst.v
rtl/hmd_precode_norm.v
rtl/hmd_precode_gain.v
rtl/hmd_precode.v
rtl/hmd_jacobi_pivot.v
rtl/hmd_jacobi_rows.v
rtl/hmd_jacobi_build.v
rtl/hmd_chol_sched.v
rtl/hmd_chol_group.v
rtl/hmd_chol_estimate.v
rtl/hmd_chol_head.v
rtl/hmd_chol_ctrl.v
rtl/hmd_chol.v

// Control
rtl/hmd_axil.v
rtl/hmd_queue.v
rtl/hmd_push_check.v
rtl/hmd_regs.v
rtl/hmd_seq.v
rtl/hmd_stats.v

// Input ports
rtl/hmd_ingest_port.v
rtl/hmd_ingest_order.v
rtl/hmd_ce_gate.v
rtl/hmd_sample_buf.v
rtl/hmd_ingest.v

// Apply and output
rtl/hmd_round_sat.v
rtl/hmd_demap_mul.v
rtl/hmd_demap_param.v
rtl/hmd_demap_llr.v
rtl/hmd_demap.v
rtl/hmd_apply_array.v
rtl/hmd_jacobi.v
rtl/hmd_apply_record.v
rtl/hmd_apply_reserve.v
rtl/hmd_apply_release.v
rtl/hmd_apply_issue.v
rtl/hmd_apply_pace.v
rtl/hmd_apply_credit.v
rtl/hmd_apply_result.v
rtl/hmd_apply.v
rtl/hmd_egress.v

// K-best search
rtl/hmd_kbest_child_target.v
rtl/hmd_kbest_child.v
rtl/hmd_kbest_sel.v
rtl/hmd_kbest_operands.v
rtl/hmd_kbest_level.v
rtl/hmd_kbest_rec.v
rtl/hmd_kbest_llr_est.v
rtl/hmd_kbest_llr_lane.v
rtl/hmd_kbest_llr.v
rtl/hmd_kbest.v

// Top level
rtl/hmd_top.v
