# =============================================================================
# wait_arb.sby : wait bound of one request channel arbiter
# =============================================================================

[tasks]
read        pdr
write       pdr
read_mixed  pdr
write_mixed pdr
read_flip   pdr
write_flip  pdr

[options]
mode prove

[engines]
abc pdr

[script]
read:        read_slang ow_pkg.sv ow_share_pkg.sv ow_eb.sv ow_share_arb.sv ow_share_req.sv wait_arb.sv --top formal_wait_arb -G WRITE=0
write:       read_slang ow_pkg.sv ow_share_pkg.sv ow_eb.sv ow_share_arb.sv ow_share_req.sv wait_arb.sv --top formal_wait_arb -G WRITE=1
read_mixed:  read_slang ow_pkg.sv ow_share_pkg.sv ow_eb.sv ow_share_arb.sv ow_share_req.sv wait_arb.sv --top formal_wait_arb -G WRITE=0 -G MIXED=1
write_mixed: read_slang ow_pkg.sv ow_share_pkg.sv ow_eb.sv ow_share_arb.sv ow_share_req.sv wait_arb.sv --top formal_wait_arb -G WRITE=1 -G MIXED=1
read_flip:   read_slang ow_pkg.sv ow_share_pkg.sv ow_eb.sv ow_share_arb.sv ow_share_req.sv wait_arb.sv --top formal_wait_arb -G WRITE=0 -G MIXED=1 -G FLIP=1
write_flip:  read_slang ow_pkg.sv ow_share_pkg.sv ow_eb.sv ow_share_arb.sv ow_share_req.sv wait_arb.sv --top formal_wait_arb -G WRITE=1 -G MIXED=1 -G FLIP=1
prep -top formal_wait_arb

[files]
../rtl/pkg/ow_pkg.sv
../rtl/share/ow_share_pkg.sv
../rtl/lib/ow_eb.sv
../rtl/share/ow_share_arb.sv
../rtl/share/ow_share_req.sv
wait_arb.sv
