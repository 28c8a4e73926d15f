rtl/lib/ow_eb.sv
rtl/lib/ow_fork.sv
rtl/lib/ow_join.sv
rtl/lib/ow_fifo.sv
rtl/lib/ow_ram_1r1w.sv
rtl/lib/ow_ram_sp.sv
