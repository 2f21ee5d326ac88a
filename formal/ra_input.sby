[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D AQ_BUILD_SMALL aq_pkg.sv aq_ram_1r1w.sv aq_ram_1rw.sv aq_ram_tile_1rw.sv fakeram_256x128.sv fakeram7_256x32.sv fakeram7_2048x39.sv aq_cmp_fifo.sv aq_log_counter.sv aq_ra_store.sv aq_ra_front.sv aq_ra_alloc.sv aq_ra.sv aq_ra_input_formal.sv --top aq_ra_input_formal
prep -top aq_ra_input_formal

[files]
../rtl/pkg/aq_pkg.sv
../rtl/common/aq_ram_1r1w.sv
../rtl/common/aq_ram_1rw.sv
../rtl/common/aq_ram_tile_1rw.sv
../rtl/models/fakeram_256x128.sv
../rtl/models/fakeram7_256x32.sv
../rtl/models/fakeram7_2048x39.sv
../rtl/cmp/aq_cmp_fifo.sv
../rtl/log/aq_log_counter.sv
../rtl/ra/aq_ra_store.sv
../rtl/ra/aq_ra_front.sv
../rtl/ra/aq_ra_alloc.sv
../rtl/ra/aq_ra.sv
aq_ra_input_formal.sv
formal/aq_ra_formal_instance.svh aq_ra_formal_instance.svh
formal/aq_ra_formal_assume.svh aq_ra_formal_assume.svh
