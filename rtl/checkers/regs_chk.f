rtl/checkers/ow_regs_chk.sv
