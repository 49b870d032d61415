[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top pt_replay_queue pt_pkg.sv pt_slice_pkg.sv pt_replay_queue.sv replay_props.sv
prep -top pt_replay_queue

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_slice_pkg.sv
../../rtl/pt_replay_queue.sv
replay_props.sv
