rtl/ime_line_dp_rd.sv
rtl/ime_line_dp_wr_rows.sv
rtl/ime_line_dp.sv
