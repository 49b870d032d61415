[tasks]
prove: default
dest: default
cover

[options]
prove: mode prove
prove: depth 3
dest: mode prove
dest: depth 3
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
~dest: read_slang --top lookup_fwd_check pt_pkg.sv pt_data_pkg.sv pt_ingress_pkg.sv pt_mshr_pkg.sv pt_regs_pkg.sv pt_slice_pkg.sv pt_sc_pkg.sv pt_walk_pkg.sv ram_1r1w_watch.sv ram_1p_free.sv pt_find_first.sv pt_tag_ecc.sv pt_tag_array.sv pt_hazard_cam.sv pt_repl_select.sv pt_repl_update.sv pt_state_array.sv pt_slice_sct.sv pt_slice_pressure_view.sv pt_slice_tag_report.sv pt_slice_lookup.sv pt_slice_ctrl.sv lookup_fwd_check.sv
dest: read_slang --top lookup_fwd_check -G CHECK_DEST=1 pt_pkg.sv pt_data_pkg.sv pt_ingress_pkg.sv pt_mshr_pkg.sv pt_regs_pkg.sv pt_slice_pkg.sv pt_sc_pkg.sv pt_walk_pkg.sv ram_1r1w_watch.sv ram_1p_free.sv pt_find_first.sv pt_tag_ecc.sv pt_tag_array.sv pt_hazard_cam.sv pt_repl_select.sv pt_repl_update.sv pt_state_array.sv pt_slice_sct.sv pt_slice_pressure_view.sv pt_slice_tag_report.sv pt_slice_lookup.sv pt_slice_ctrl.sv lookup_fwd_check.sv
prep -top lookup_fwd_check

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_data_pkg.sv
../../rtl/pt_ingress_pkg.sv
../../rtl/pt_mshr_pkg.sv
../../rtl/pt_regs_pkg.sv
../../rtl/pt_slice_pkg.sv
../../rtl/pt_sc_pkg.sv
../../rtl/pt_walk_pkg.sv
ram_1r1w_watch.sv
ram_1p_free.sv
../../rtl/pt_find_first.sv
../../rtl/pt_tag_ecc.sv
../../rtl/pt_tag_array.sv
../../rtl/pt_hazard_cam.sv
../../rtl/pt_repl_select.sv
../../rtl/pt_repl_update.sv
../../rtl/pt_state_array.sv
../../rtl/pt_slice_sct.sv
../../rtl/pt_slice_pressure_view.sv
../../rtl/pt_slice_tag_report.sv
../../rtl/pt_slice_lookup.sv
../../rtl/pt_slice_ctrl.sv
lookup_fwd_check.sv
