rtl/ime_axi_slv_pkg.sv
rtl/ime_axi_slv_split.sv
rtl/ime_axi_slv_first.sv
rtl/ime_axi_slv_order.sv
rtl/ime_axi_slv_hazard.sv
rtl/ime_axi_slv_rob.sv
rtl/ime_axi_slv_wresp.sv
rtl/ime_axi_slv_wbuf.sv
rtl/ime_axi_slv.sv
rtl/ime_csr.sv

