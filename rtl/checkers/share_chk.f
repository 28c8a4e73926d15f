rtl/checkers/ow_share_chk.sv
rtl/checkers/ow_share_chk_bind.sv
