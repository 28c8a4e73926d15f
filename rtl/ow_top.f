rtl/pkg/ow_pkg.sv
rtl/if/ow_axi_if.sv
rtl/if/ow_cfg_if.sv
rtl/if/ow_prog_if.sv
rtl/if/ow_seq_ctl_if.sv
rtl/if/ow_share_ctl_if.sv
rtl/if/ow_fmap_ctl_if.sv
rtl/if/ow_run_if.sv
rtl/if/ow_step_if.sv
rtl/if/ow_bist_axi_if.sv
rtl/if/ow_rret_if.sv
rtl/if/ow_rdec_if.sv
rtl/if/ow_cmp_if.sv
rtl/if/ow_werr_if.sv
rtl/if/ow_fwdec_if.sv
-f rtl/lib/lib.f
-f rtl/regs/regs.f
-f rtl/seq/seq.f
-f rtl/addr/addr.f
-f rtl/issue/issue.f
-f rtl/cmp/cmp.f
-f rtl/fmap/fmap.f
-f rtl/share/share.f
rtl/top/ow_top.sv
