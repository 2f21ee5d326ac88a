[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 96

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D AQ_BUILD_SMALL -D TAP_CDC_FRESH aq_pkg.sv aq_sync.sv aq_tap_cdc.sv aq_tap_cdc_formal.sv --top aq_tap_cdc_formal
prep -top aq_tap_cdc_formal

[files]
../rtl/pkg/aq_pkg.sv
../rtl/common/aq_sync.sv
../rtl/access/aq_tap_cdc.sv
aq_tap_cdc_formal.sv
