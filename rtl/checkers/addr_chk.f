rtl/checkers/ow_addr_chk.sv
