[tasks]
ring
bound

[options]
mode prove
ring: depth 2
bound: depth 2

[engines]
smtbmc bitwuzla

[script]
ring: read_slang -D WTRK_LIVE_RING --top pt_wtrk pt_pkg.sv pt_ingress_pkg.sv pt_fifo.sv pt_find_first.sv pt_ingress_pick.sv pt_wtrk.sv wtrk_live_props.sv
bound: read_slang --top pt_wtrk pt_pkg.sv pt_ingress_pkg.sv pt_fifo.sv pt_find_first.sv pt_ingress_pick.sv pt_wtrk.sv wtrk_live_props.sv
prep -top pt_wtrk

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_ingress_pkg.sv
../../rtl/pt_fifo.sv
../../rtl/pt_find_first.sv
../../rtl/pt_ingress_pick.sv
../../rtl/pt_wtrk.sv
wtrk_live_props.sv
