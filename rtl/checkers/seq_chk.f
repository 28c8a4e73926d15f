rtl/checkers/ow_seq_chk.sv
