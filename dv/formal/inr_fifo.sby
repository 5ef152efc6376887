# ==============================================================================
# inr_fifo.sby : inr_fifo ordering, count and handshake proofs
# ==============================================================================

[tasks]
depth2
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -G DEPTH=2 --top inr_fifo_formal inr_fifo.sv inr_formal_reset.sv inr_formal_order.sv inr_fifo_formal.sv
depth3: read_slang -G DEPTH=3 --top inr_fifo_formal inr_fifo.sv inr_formal_reset.sv inr_formal_order.sv inr_fifo_formal.sv
depth4: read_slang -G DEPTH=4 --top inr_fifo_formal inr_fifo.sv inr_formal_reset.sv inr_formal_order.sv inr_fifo_formal.sv
prep -top inr_fifo_formal

[files]
../../rtl/inr_fifo.sv
inr_formal_reset.sv
inr_formal_order.sv
inr_fifo_formal.sv
