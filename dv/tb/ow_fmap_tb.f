rtl/pkg/ow_pkg.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_run_if.sv
rtl/if/ow_cmp_if.sv
rtl/if/ow_werr_if.sv
rtl/if/ow_fmap_ctl_if.sv
rtl/lib/ow_fifo.sv
rtl/lib/ow_ram_1r1w.sv
rtl/lib/ow_ram_sp.sv
-f dv/models/macros.f
-f rtl/fmap/fmap.f
-f rtl/checkers/fmap_chk.f
dv/tb/ow_fmap_tb.sv
