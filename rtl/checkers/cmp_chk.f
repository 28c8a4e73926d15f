rtl/checkers/ow_cmp_chk_datagen.sv
rtl/checkers/ow_cmp_chk.sv
