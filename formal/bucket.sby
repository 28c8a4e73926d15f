# =============================================================================
# bucket.sby : BIST share token bucket level bounds
# =============================================================================

[tasks]
prove
pdr

[options]
mode prove
prove: depth 2

[engines]
prove: smtbmc yices
pdr: abc pdr

[script]
read_slang ow_pkg.sv ow_share_pkg.sv ow_share_bucket.sv bucket.sv --top formal_bucket
prep -top formal_bucket

[files]
../rtl/pkg/ow_pkg.sv
../rtl/share/ow_share_pkg.sv
../rtl/share/ow_share_bucket.sv
bucket.sv
