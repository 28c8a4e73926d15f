rtl/pkg/ow_pkg.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_run_if.sv
rtl/if/ow_rdec_if.sv
rtl/if/ow_cmp_if.sv
-f rtl/cmp/cmp.f
-f rtl/checkers/cmp_chk.f
dv/tb/ow_cmp_tb.sv
