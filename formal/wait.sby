# =============================================================================
# wait.sby : mission wait bound of the whole ow_share
# =============================================================================

[tasks]
bmc3

[options]
mode bmc
depth 22

[engines]
abc bmc3

[script]
read_slang -f files.f wait.sv --top formal_wait
prep -top formal_wait

[files]
files.f
../rtl/pkg/ow_pkg.sv
../rtl/share/ow_share_pkg.sv
../rtl/if/ow_axi_if.sv
../rtl/if/ow_bist_axi_if.sv
../rtl/if/ow_cfg_if.sv
../rtl/if/ow_fwdec_if.sv
../rtl/if/ow_run_if.sv
../rtl/if/ow_share_ctl_if.sv
../rtl/lib/ow_eb.sv
../rtl/lib/ow_fifo.sv
../rtl/lib/ow_join.sv
../rtl/share/ow_share_arb.sv
../rtl/share/ow_share_req.sv
../rtl/share/ow_share_port.sv
../rtl/share/ow_share_track.sv
../rtl/share/ow_share_local.sv
../rtl/share/ow_share_resp.sv
../rtl/share/ow_share_route.sv
../rtl/share/ow_share_worder.sv
../rtl/share/ow_share_bist.sv
../rtl/share/ow_share_win.sv
../rtl/share/ow_share_bucket.sv
../rtl/share/ow_share_stage.sv
../rtl/share/ow_share_online.sv
../rtl/share/ow_share_status.sv
../rtl/addr/ow_addr_dec.sv
../rtl/share/ow_share.sv
wait.sv
