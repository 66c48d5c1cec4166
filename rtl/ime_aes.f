rtl/ime_aes_sbox.sv
rtl/ime_aes_round.sv
rtl/ime_aes_pipe.sv
rtl/ime_aes_keyexp.sv
rtl/ime_aes_issue.sv
rtl/ime_aes_cmac.sv
rtl/ime_aes.sv
