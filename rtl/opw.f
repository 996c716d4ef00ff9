rtl/pkg/opw_pkg.sv
rtl/lib/opw_secded_pkg.sv
rtl/lib/opw_fifo.sv
rtl/lib/opw_rr_arb.sv
rtl/lib/opw_ram_sp.sv
rtl/lib/opw_ram_1r1w.sv
rtl/lib/opw_secded_enc.sv
rtl/lib/opw_secded_dec.sv
rtl/lib/opw_rst_sync.sv
rtl/lib/opw_rst_pipe.sv
rtl/lib/opw_err_pick.sv
rtl/cmdq/opw_cmdq.sv
rtl/cmdq/opw_cmdq_access.sv
rtl/cmdq/opw_cmdq_barrier.sv
rtl/cmdq/opw_cmdq_core.sv
rtl/cmdq/opw_cmdq_fetch.sv
rtl/cmdq/opw_cmdq_index.sv
rtl/cmdq/opw_cmdq_launch.sv
rtl/cmdq/opw_cmdq_release.sv
rtl/cmdq/opw_cmdq_state.sv
rtl/cmdq/opw_cmdq_table.sv
rtl/sched/opw_sched_pkg.sv
rtl/sched/opw_sched.sv
rtl/sched/opw_sched_cmd.sv
rtl/sched/opw_sched_ctx.sv
rtl/sched/opw_sched_fetch.sv
rtl/sched/opw_sched_leaves.sv
rtl/sched/opw_sched_positions.sv
rtl/sched/opw_sched_plan.sv
rtl/sched/opw_sched_res.sv
rtl/sched/opw_sched_table.sv
rtl/sched/opw_sched_rdmux.sv
rtl/sched/opw_sched_join.sv
rtl/sched/opw_sched_seq.sv
rtl/sched/opw_sched_stage.sv
rtl/sched/opw_sched_records.sv
rtl/rd/opw_rd_pkg.sv
rtl/rd/opw_rd.sv
rtl/rd/opw_rd_ar.sv
rtl/rd/opw_rd_client.sv
rtl/rd/opw_rd_deliver.sv
rtl/rd/opw_rd_deliver_bulk.sv
rtl/rd/opw_rd_chain.sv
rtl/rd/opw_rd_extract.sv
rtl/rd/opw_rd_gather.sv
rtl/rd/opw_rd_mul.sv
rtl/rd/opw_rd_readout.sv
rtl/rd/opw_rd_scan.sv
rtl/rd/opw_rd_scan_issue.sv
rtl/rd/opw_rd_scan_seq.sv
rtl/rd/opw_rd_scan_walk.sv
rtl/rd/opw_rd_split.sv
rtl/rd/opw_rd_stripe.sv
rtl/rd/opw_rd_stripe_issue.sv
rtl/rd/opw_rd_stripe_plan.sv
rtl/rd/opw_rd_track.sv
rtl/wr/opw_wr.sv
rtl/wr/opw_wr_burst.sv
rtl/wr/opw_wr_chain.sv
rtl/wr/opw_wr_ctrl.sv
rtl/wr/opw_wr_port.sv
rtl/wr/opw_wr_port_err.sv
rtl/wr/opw_wr_port_w.sv
rtl/wr/opw_wr_stream.sv
rtl/spm/opw_spm.sv
rtl/spm/opw_spm_bank.sv
rtl/spm/opw_spm_request.sv
rtl/spm/opw_spm_return.sv
rtl/norm/opw_norm_pkg.sv
rtl/norm/opw_norm_tile.sv
rtl/norm/opw_norm_col.sv
rtl/norm/opw_norm_key.sv
rtl/norm/opw_norm_pack.sv
rtl/norm/opw_norm.sv
rtl/bsort/opw_bsort_pkg.sv
rtl/bsort/opw_bsort_stage.sv
rtl/bsort/opw_bsort_ranks.sv
rtl/bsort/opw_bsort_net_lo.sv
rtl/bsort/opw_bsort_net_hi.sv
rtl/bsort/opw_bsort_in.sv
rtl/bsort/opw_bsort_issue.sv
rtl/bsort/opw_bsort_refine.sv
rtl/bsort/opw_bsort_held.sv
rtl/bsort/opw_bsort_out.sv
rtl/bsort/opw_bsort.sv
rtl/merge/opw_merge_pkg.sv
rtl/merge/opw_merge.sv
rtl/merge/opw_merge_fetch_group.sv
rtl/merge/opw_merge_fetch_issue.sv
rtl/merge/opw_merge_fetch.sv
rtl/merge/opw_merge_lcode.sv
rtl/merge/opw_merge_node.sv
rtl/merge/opw_merge_out.sv
rtl/merge/opw_merge_pack.sv
rtl/merge/opw_merge_refill_next.sv
rtl/merge/opw_merge_refill_issue.sv
rtl/merge/opw_merge_refill_lists.sv
rtl/merge/opw_merge_refill_land.sv
rtl/merge/opw_merge_refill.sv
rtl/merge/opw_merge_join.sv
rtl/merge/opw_merge_tie.sv
rtl/merge/opw_merge_root.sv
rtl/merge/opw_merge_store.sv
rtl/merge/opw_merge_leafpos.sv
rtl/merge/opw_merge_subtree.sv
rtl/merge/opw_merge_tree.sv
rtl/merge/opw_merge_wide.sv
rtl/csr/opw_csr.sv
rtl/part/opw_part_pkg.sv
rtl/part/opw_part_align.sv
rtl/part/opw_part_hash.sv
rtl/part/opw_part_hist.sv
rtl/part/opw_part_dispatch.sv
rtl/part/opw_part_bank.sv
rtl/part/opw_part_port.sv
rtl/part/opw_part_scatter.sv
rtl/part/opw_part_out.sv
rtl/part/opw_part_ctrl.sv
rtl/part/opw_part.sv
rtl/hjoin/opw_hjoin_pkg.sv
rtl/hjoin/opw_hjoin_unpack.sv
rtl/hjoin/opw_hjoin_hash.sv
rtl/hjoin/opw_hjoin_rdport.sv
rtl/hjoin/opw_hjoin_build_read.sv
rtl/hjoin/opw_hjoin_build_slot.sv
rtl/hjoin/opw_hjoin_build_write.sv
rtl/hjoin/opw_hjoin_build.sv
rtl/hjoin/opw_hjoin_bloom.sv
rtl/hjoin/opw_hjoin_walk.sv
rtl/hjoin/opw_hjoin_mark.sv
rtl/hjoin/opw_hjoin_unmatched.sv
rtl/hjoin/opw_hjoin_verify.sv
rtl/hjoin/opw_hjoin_store.sv
rtl/hjoin/opw_hjoin_rowfetch.sv
rtl/hjoin/opw_hjoin_probe_ports.sv
rtl/hjoin/opw_hjoin_probe_read.sv
rtl/hjoin/opw_hjoin_probe_issue.sv
rtl/hjoin/opw_hjoin_probe_compare.sv
rtl/hjoin/opw_hjoin_probe_confirm.sv
rtl/hjoin/opw_hjoin_probe_pick.sv
rtl/hjoin/opw_hjoin_probe_beat.sv
rtl/hjoin/opw_hjoin_probe_chain.sv
rtl/hjoin/opw_hjoin_probe_emit.sv
rtl/hjoin/opw_hjoin_probe.sv
rtl/hjoin/opw_hjoin.sv
rtl/filt/opw_filt_pkg.sv
rtl/filt/opw_filt_load.sv
rtl/filt/opw_filt_beats.sv
rtl/filt/opw_filt_eval.sv
rtl/filt/opw_filt_pack.sv
rtl/filt/opw_filt_front.sv
rtl/filt/opw_filt_route.sv
rtl/filt/opw_filt.sv
rtl/top/opw_top.sv
