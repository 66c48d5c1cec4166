rtl/ime_ghash_mul.sv
rtl/ime_ghash.sv
