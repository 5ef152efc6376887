-f inr_bank.f
-f inr_alu.f
