[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D AQ_BUILD_SMALL aq_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv aq_ram_1r1w.sv aq_cmp_fifo.sv aq_log_counter.sv aq_log_fifo.sv aq_log_hist.sv aq_log.sv aq_log_count_formal.sv --top aq_log_count_formal
prep -top aq_log_count_formal

[files]
../rtl/pkg/aq_pkg.sv
../rtl/models/fakeregfile_64x64.sv
../rtl/models/fakeregfile_128x64.sv
../rtl/common/aq_ram_1r1w.sv
../rtl/cmp/aq_cmp_fifo.sv
../rtl/log/aq_log_counter.sv
../rtl/log/aq_log_fifo.sv
../rtl/log/aq_log_hist.sv
../rtl/log/aq_log.sv
aq_log_count_formal.sv
