# =============================================================================
# route_merge.sby : per-ID response order at one port merge
# =============================================================================

[tasks]
read
write

[options]
mode prove

[engines]
abc pdr

[script]
read:  read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=1
write: read_slang ow_pkg.sv ow_share_pkg.sv ow_share_track.sv ow_share_local.sv route_merge.sv --top formal_route_merge -G READ=0
prep -top formal_route_merge

[files]
../rtl/pkg/ow_pkg.sv
../rtl/share/ow_share_pkg.sv
../rtl/share/ow_share_track.sv
../rtl/share/ow_share_local.sv
route_merge.sv
