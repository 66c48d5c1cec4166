rtl/ime_reenc_store.sv
rtl/ime_reenc.sv
