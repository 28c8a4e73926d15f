rtl/regs/ow_regs_map_check.sv
rtl/regs/ow_regs_win.sv
rtl/regs/ow_regs_prog.sv
rtl/regs/ow_regs.sv
