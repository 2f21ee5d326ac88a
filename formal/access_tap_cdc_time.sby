[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -D AQ_BUILD_SMALL -D TAP_CDC_TIME aq_pkg.sv aq_sync.sv aq_tap_cdc.sv aq_tap_cdc_formal.sv --top aq_tap_cdc_formal
prep -top aq_tap_cdc_formal

[files]
../rtl/pkg/aq_pkg.sv
../rtl/common/aq_sync.sv
../rtl/access/aq_tap_cdc.sv
aq_tap_cdc_formal.sv
