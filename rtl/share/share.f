rtl/share/ow_share_pkg.sv
rtl/share/ow_share_arb.sv
rtl/share/ow_share_req.sv
rtl/share/ow_share_port.sv
rtl/share/ow_share_track.sv
rtl/share/ow_share_local.sv
rtl/share/ow_share_resp.sv
rtl/share/ow_share_route.sv
rtl/share/ow_share_worder.sv
rtl/share/ow_share_bist.sv
rtl/share/ow_share_win.sv
rtl/share/ow_share_bucket.sv
rtl/share/ow_share_stage.sv
rtl/share/ow_share_online.sv
rtl/share/ow_share_status.sv
rtl/share/ow_share.sv
