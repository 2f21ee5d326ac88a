+define+AQ_BUILD_SMALL
rtl/pkg/aq_pkg.sv
rtl/agen/aq_agen_pkg.sv
rtl/cmp/aq_cmp_pkg.sv
rtl/sched/aq_sched_pkg.sv
rtl/common/aq_fifo.sv
rtl/common/aq_ram_1r1w.sv
rtl/common/aq_ram_1rw.sv
rtl/common/aq_ram_tile_1rw.sv
rtl/common/aq_reset_sync.sv
rtl/common/aq_sync.sv
rtl/access/aq_access.sv
rtl/access/aq_apb.sv
rtl/access/aq_regs.sv
rtl/access/aq_regs_access.sv
rtl/access/aq_regs_cfg.sv
rtl/access/aq_tap.sv
rtl/access/aq_tap_cdc.sv
rtl/prog/aq_prog_check.sv
rtl/prog/aq_prog_geom.sv
rtl/prog/aq_prog_mul.sv
rtl/prog/aq_prog_store.sv
rtl/prog/aq_prog_sweep.sv
rtl/prog/aq_prog_ops.sv
rtl/prog/aq_prog_branch.sv
rtl/prog/aq_prog_bound.sv
rtl/seq/aq_seq.sv
rtl/seq/aq_seq_elem.sv
rtl/seq/aq_seq_fetch.sv
rtl/seq/aq_seq_loops.sv
rtl/seq/aq_seq_steps.sv
rtl/agen/aq_agen.sv
rtl/agen/aq_agen_walk.sv
rtl/dgen/aq_dgen.sv
rtl/dgen/aq_euler5_table.sv
rtl/dgen/aq_two_group_table.sv
rtl/dgen/aq_euler_rom.sv
rtl/sched/aq_sched.sv
rtl/sched/aq_sched_bank.sv
rtl/sched/aq_sched_hold.sv
rtl/sched/aq_sched_window.sv
rtl/sched/aq_sched_maint.sv
rtl/sched/aq_sched_col.sv
rtl/sched/aq_sched_row.sv
rtl/sched/aq_sched_run.sv
rtl/sched/aq_sched_pause.sv
rtl/sched/aq_sched_refresh.sv
rtl/sched/aq_sched_split_cnt.sv
rtl/cmp/aq_cmp.sv
rtl/cmp/aq_cmp_credit.sv
rtl/cmp/aq_cmp_diff.sv
rtl/cmp/aq_cmp_fifo.sv
rtl/cmp/aq_cmp_head.sv
rtl/log/aq_log.sv
rtl/log/aq_log_counter.sv
rtl/log/aq_log_hist.sv
rtl/log/aq_log_fifo.sv
rtl/ra/aq_ra.sv
rtl/ra/aq_ra_alloc.sv
rtl/ra/aq_ra_front.sv
rtl/ra/aq_ra_store.sv
rtl/disp/aq_disp.sv
rtl/disp/aq_disp_reduce.sv
rtl/repair/aq_repair.sv
rtl/repair/aq_repair_chain.sv
rtl/repair/aq_repair_fuse.sv
rtl/repair/aq_repair_merge.sv
rtl/repair/aq_repair_window.sv
rtl/chan/aq_chan.sv
rtl/top/aq_top.sv
