[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D AQ_BUILD_SMALL aq_pkg.sv aq_prog_mul.sv aq_prog_mul_mutant.sv aq_m14_equiv.sv --top aq_m14_equiv
prep -top aq_m14_equiv

[files]
aq_pkg.sv
aq_prog_mul.sv
aq_prog_mul_mutant.sv
aq_m14_equiv.sv
