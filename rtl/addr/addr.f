rtl/addr/ow_addr_enc.sv
rtl/addr/ow_addr_dec.sv
rtl/addr/ow_addr.sv
