# =============================================================================
# route_merge.sby : per-ID response order at one port merge
# =============================================================================

[tasks]
read_state   prove
read_inside  prove
read_order   prove
write_state  prove
write_inside prove
write_order  prove
read_bmc     bmc
write_bmc    bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 7

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3

[script]
read_state:   read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=1 -G PART=0
read_inside:  read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=1 -G PART=1
read_order:   read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=1 -G PART=2
read_bmc:     read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=1 -G PART=3
write_state:  read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=0 -G PART=0
write_inside: read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=0 -G PART=1
write_order:  read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=0 -G PART=2
write_bmc:    read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=0 -G PART=3
prep -top formal_route_merge

[files]
../rtl/pkg/ow_pkg.sv
../rtl/share/ow_share_pkg.sv
../rtl/share/ow_share_track.sv
../rtl/share/ow_share_local.sv
route_merge.sv
