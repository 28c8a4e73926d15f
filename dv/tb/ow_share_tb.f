rtl/pkg/ow_pkg.sv
rtl/if/ow_axi_if.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_share_ctl_if.sv
rtl/if/ow_run_if.sv
rtl/if/ow_bist_axi_if.sv
rtl/if/ow_fwdec_if.sv
-f rtl/lib/lib.f
-f rtl/share/share.f
rtl/addr/ow_addr_dec.sv
-f rtl/checkers/lib_chk.f
-f rtl/checkers/share_chk.f
rtl/checkers/ow_formal_wait_port.sv
rtl/checkers/ow_formal_wait_port_bind.sv
dv/tb/ow_share_tb.sv
rtl/checkers/ow_formal_wait.sv
rtl/checkers/ow_formal_route.sv
rtl/checkers/ow_formal_share_bind.sv
