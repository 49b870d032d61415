[tasks]
depth2
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top fifo_check -G DEPTH=2 pt_fifo.sv fifo_check.sv
depth4: read_slang --top fifo_check -G DEPTH=4 pt_fifo.sv fifo_check.sv
prep -top fifo_check

[files]
../../rtl/pt_fifo.sv
fifo_check.sv
