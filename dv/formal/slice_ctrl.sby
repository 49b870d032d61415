[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top pt_slice_ctrl pt_pkg.sv pt_data_pkg.sv pt_ingress_pkg.sv pt_mshr_pkg.sv pt_regs_pkg.sv pt_slice_pkg.sv pt_sc_pkg.sv pt_walk_pkg.sv pt_repl_update.sv pt_slice_ctrl.sv slice_ctrl_props.sv
prep -top pt_slice_ctrl

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_data_pkg.sv
../../rtl/pt_ingress_pkg.sv
../../rtl/pt_mshr_pkg.sv
../../rtl/pt_regs_pkg.sv
../../rtl/pt_slice_pkg.sv
../../rtl/pt_sc_pkg.sv
../../rtl/pt_walk_pkg.sv
../../rtl/pt_repl_update.sv
../../rtl/pt_slice_ctrl.sv
slice_ctrl_props.sv
