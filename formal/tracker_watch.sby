# =============================================================================
# tracker_watch.sby : ID free list ownership at the sizes of ow_issue
# =============================================================================

[tasks]
read
write

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read:  read_slang ow_issue_ids.sv tracker_watch.sv --top formal_tracker_watch -G IDS=128
write: read_slang ow_issue_ids.sv tracker_watch.sv --top formal_tracker_watch -G IDS=64
prep -top formal_tracker_watch
memory_map
opt -fast

[files]
../rtl/issue/ow_issue_ids.sv
tracker_watch.sv
