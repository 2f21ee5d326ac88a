[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D AQ_BUILD_SMALL aq_pkg.sv aq_sched_pkg.sv aq_sched_split_cnt.sv aq_sched_bank.sv aq_sched_hold.sv aq_sched_pause.sv aq_sched_refresh.sv aq_sched_window.sv aq_sched_maint.sv aq_sched_col.sv aq_sched_row.sv aq_sched_run.sv aq_sched.sv aq_sched_timing_formal.sv --top aq_sched_timing_formal
prep -top aq_sched_timing_formal

[files]
../rtl/pkg/aq_pkg.sv
../rtl/sched/aq_sched_pkg.sv
../rtl/sched/aq_sched_split_cnt.sv
../rtl/sched/aq_sched_bank.sv
../rtl/sched/aq_sched_hold.sv
../rtl/sched/aq_sched_pause.sv
../rtl/sched/aq_sched_refresh.sv
../rtl/sched/aq_sched_window.sv
../rtl/sched/aq_sched_maint.sv
../rtl/sched/aq_sched_col.sv
../rtl/sched/aq_sched_row.sv
../rtl/sched/aq_sched_run.sv
../rtl/sched/aq_sched.sv
aq_sched_timing_formal.sv
