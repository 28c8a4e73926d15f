ow_pkg.sv
ow_share_pkg.sv
ow_axi_if.sv
ow_bist_axi_if.sv
ow_cfg_if.sv
ow_fwdec_if.sv
ow_run_if.sv
ow_share_ctl_if.sv
ow_eb.sv
ow_fifo.sv
ow_join.sv
ow_share_arb.sv
ow_share_req.sv
ow_share_port.sv
ow_share_track.sv
ow_share_local.sv
ow_share_resp.sv
ow_share_route.sv
ow_share_worder.sv
ow_share_bist.sv
ow_share_win.sv
ow_share_bucket.sv
ow_share_stage.sv
ow_share_online.sv
ow_share_status.sv
ow_addr_dec.sv
ow_share.sv
