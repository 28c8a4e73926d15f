rtl/fmap/ow_fmap_lanes.sv
rtl/fmap/ow_fmap_cols.sv
rtl/fmap/ow_fmap_rowtab.sv
rtl/fmap/ow_fmap_log.sv
rtl/fmap/ow_fmap_werr.sv
rtl/fmap/ow_fmap_bitmap.sv
rtl/fmap/ow_fmap_classify.sv
rtl/fmap/ow_fmap_regs.sv
rtl/fmap/ow_fmap.sv
