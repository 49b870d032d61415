[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top sct_fwd_check pt_pkg.sv pt_slice_pkg.sv ram_1r1w_watch.sv pt_slice_sct.sv pt_state_array.sv sct_fwd_check.sv
prep -top sct_fwd_check

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_slice_pkg.sv
ram_1r1w_watch.sv
../../rtl/pt_slice_sct.sv
../../rtl/pt_state_array.sv
sct_fwd_check.sv
