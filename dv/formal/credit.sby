[tasks]
credits2: default
credits3_stages1: default
credits4_stages2: default
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 24

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
credits2: read_slang --top credit_check -G CREDITS=2 pt_credit_tx.sv pt_credit_fifo.sv credit_check.sv
credits3_stages1: read_slang --top credit_check -G CREDITS=3 -G FORWARD_STAGES=1 -G RETURN_STAGES=1 pt_credit_tx.sv pt_credit_fifo.sv credit_check.sv
credits4_stages2: read_slang --top credit_check -G CREDITS=4 -G FORWARD_STAGES=2 -G RETURN_STAGES=2 pt_credit_tx.sv pt_credit_fifo.sv credit_check.sv
cover: read_slang --top credit_check -G CREDITS=4 -G FORWARD_STAGES=2 -G RETURN_STAGES=2 pt_credit_tx.sv pt_credit_fifo.sv credit_check.sv
prep -top credit_check

[files]
../../rtl/pt_credit_tx.sv
../../rtl/pt_credit_fifo.sv
credit_check.sv
