[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D AQ_BUILD_SMALL aq_pkg.sv fakeregfile_128x64.sv aq_ram_1r1w.sv aq_cmp_pkg.sv aq_cmp_fifo.sv aq_cmp_diff.sv aq_cmp_head.sv aq_cmp_credit.sv aq_cmp.sv aq_cmp_formal.sv --top aq_cmp_formal
prep -top aq_cmp_formal

[files]
../rtl/pkg/aq_pkg.sv
../rtl/models/fakeregfile_128x64.sv
../rtl/common/aq_ram_1r1w.sv
../rtl/cmp/aq_cmp_pkg.sv
../rtl/cmp/aq_cmp_fifo.sv
../rtl/cmp/aq_cmp_diff.sv
../rtl/cmp/aq_cmp_head.sv
../rtl/cmp/aq_cmp_credit.sv
../rtl/cmp/aq_cmp.sv
aq_cmp_formal.sv
