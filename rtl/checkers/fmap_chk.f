rtl/checkers/ow_fmap_chk.sv
rtl/checkers/ow_fmap_chk_log.sv
rtl/checkers/ow_fmap_chk_bitmap.sv
rtl/checkers/ow_fmap_chk_classify.sv
