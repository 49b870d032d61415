[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rr_arb_check pt_find_first.sv pt_rr_arb.sv rr_arb_check.sv
prep -top rr_arb_check

[files]
../../rtl/pt_find_first.sv
../../rtl/pt_rr_arb.sv
rr_arb_check.sv
