rtl/bind/hd_bind_cpl.sv
rtl/bind/hd_bind_wb.sv
rtl/bind/hd_bind.sv
