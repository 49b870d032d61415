[tasks]
answer
order
chain

[options]
answer: mode prove
answer: depth 2
order: mode bmc
order: depth 14
chain: mode bmc
chain: depth 10

[engines]
answer: smtbmc bitwuzla
order: abc bmc3
chain: abc bmc3

[script]
answer: read_slang -D WTRK_ANSWER --top pt_wtrk pt_pkg.sv pt_ingress_pkg.sv pt_fifo.sv pt_find_first.sv pt_ingress_pick.sv pt_wtrk.sv wtrk_props.sv
order: read_slang --top pt_wtrk pt_pkg.sv pt_ingress_pkg.sv pt_fifo.sv pt_find_first.sv pt_ingress_pick.sv pt_wtrk.sv wtrk_props.sv
chain: read_slang -D WTRK_CHAIN --top pt_wtrk pt_pkg.sv pt_ingress_pkg.sv pt_fifo.sv pt_find_first.sv pt_ingress_pick.sv pt_wtrk.sv wtrk_props.sv
prep -top pt_wtrk

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_ingress_pkg.sv
../../rtl/pt_fifo.sv
../../rtl/pt_find_first.sv
../../rtl/pt_ingress_pick.sv
../../rtl/pt_wtrk.sv
wtrk_props.sv
