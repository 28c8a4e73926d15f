rtl/cmp/ow_cmp_count3.sv
rtl/cmp/ow_datagen.sv
rtl/cmp/ow_cmp.sv
