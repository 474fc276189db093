[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read -formal lr_arb_rr.v lr_arb.v lr_arb_formal.sv
prep -top lr_arb_formal

[files]
../../rtl/include/lr_defs.vh
../../rtl/arb/lr_arb_rr.v
../../rtl/arb/lr_arb.v
lr_arb_formal.sv
