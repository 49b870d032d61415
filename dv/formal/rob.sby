[options]
mode bmc
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang --top pt_rob pt_pkg.sv pt_ingress_pkg.sv ram_1r1w_watch.sv pt_fifo.sv pt_find_first.sv pt_ingress_pick.sv pt_rob.sv rob_props.sv
prep -top pt_rob

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_ingress_pkg.sv
ram_1r1w_watch.sv
../../rtl/pt_fifo.sv
../../rtl/pt_find_first.sv
../../rtl/pt_ingress_pick.sv
../../rtl/pt_rob.sv
rob_props.sv
