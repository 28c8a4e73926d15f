# =============================================================================
# wait_online.sby : mission wait bound with windows and BIST share
# =============================================================================

[tasks]
bmc3
bmc_yices
pdr
cover

[options]
bmc3: mode bmc
bmc3: depth 22
bmc_yices: mode bmc
bmc_yices: depth 22
pdr: mode prove
cover: mode cover
cover: depth 24

[engines]
bmc3: abc bmc3
bmc_yices: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
read_slang -f files.f wait_online.sv --top formal_wait_online
prep -top formal_wait_online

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
wait_online.sv
