inr_pkg.sv
-f inr_macros.f
inr_ram_1r1w.sv
inr_skid.sv
inr_bank_pkg.sv
inr_secded_enc.sv
inr_secded_dec.sv
inr_bank_word_enc.sv
inr_bank_word_dec.sv
inr_bank_collide.sv
inr_bank.sv
