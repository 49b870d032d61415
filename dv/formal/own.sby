[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top own_check pt_pkg.sv pt_data_pkg.sv pt_ingress_pkg.sv pt_mshr_pkg.sv pt_regs_pkg.sv pt_slice_pkg.sv pt_sc_pkg.sv pt_walk_pkg.sv pt_repl_update.sv pt_hazard_cam.sv pt_slice_ctrl.sv own_check.sv
prep -top own_check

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
../../rtl/pt_hazard_cam.sv
../../rtl/pt_slice_ctrl.sv
own_check.sv
