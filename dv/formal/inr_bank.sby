# ==============================================================================
# inr_bank.sby : no lost update on one word of the bank
# ==============================================================================

# Bounded. A merge takes 13 cycles from its handshake to its write, so the
# loop of one word spans most of the depth, and each further step roughly
# doubles the solver time. Twenty-one steps are a reset and twenty cycles of
# traffic. They cover a first merge and a second one to the same word that
# arrives up to seven cycles later: forwarded from the priority stage,
# forwarded from the collision queue (two entries here) or read again after
# the write. The second merge reaches the ALU by step 20, where a lost update
# fails the chain property. Longer chains and queues are compared only in
# simulation.

[tasks]
sum

[options]
mode bmc
depth 21

[engines]
abc bmc3

[script]
# The harness names signals inside the bank, so the bank and the harness are
# elaborated together. SYNTHESIS leaves out the bank's own assertions, whose
# implications read_slang rejects.
read_slang -D SYNTHESIS -G NUM_SLOTS=2 -G QUEUE_DEPTH=2 --top inr_bank_formal inr_pkg.sv inr_bank_pkg.sv inr_ram_1r1w.sv inr_skid.sv inr_secded_enc.sv inr_secded_dec.sv inr_bank_word_enc.sv inr_bank_word_dec.sv inr_bank_collide.sv inr_bank.sv inr_formal_reset.sv inr_bank_formal.sv
prep -top inr_bank_formal
# The RAM model's undefined read data must stay free, so it is driven before
# the undefined bits below are folded away
setundef -undriven -anyseq
flatten
techmap
# The part select that clears a freed slot's valid bits leaves undefined
# bits past the vector, which the AIGER writer refuses. They are never
# selected.
opt_expr -mux_undef

[files]
../../rtl/inr_pkg.sv
../../rtl/inr_bank_pkg.sv
inr_ram_1r1w.sv
../../rtl/inr_skid.sv
../../rtl/inr_secded_enc.sv
../../rtl/inr_secded_dec.sv
../../rtl/inr_bank_word_enc.sv
../../rtl/inr_bank_word_dec.sv
../../rtl/inr_bank_collide.sv
../../rtl/inr_bank.sv
inr_formal_reset.sv
inr_bank_formal.sv
