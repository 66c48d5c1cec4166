rtl/ime_reenc.sv
