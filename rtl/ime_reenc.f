rtl/ime_reenc_scan.sv
rtl/ime_reenc_retry.sv
rtl/ime_reenc.sv
