# =============================================================================
# tracker.sby : ID free list ownership proof
# =============================================================================

[tasks]
ids4
ids8
ids16
ids32

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
ids4:  read_slang ow_issue_ids.sv tracker.sv --top formal_tracker -G IDS=4
ids8:  read_slang ow_issue_ids.sv tracker.sv --top formal_tracker -G IDS=8
ids16: read_slang ow_issue_ids.sv tracker.sv --top formal_tracker -G IDS=16
ids32: read_slang ow_issue_ids.sv tracker.sv --top formal_tracker -G IDS=32
prep -top formal_tracker
memory_map
opt -fast

[files]
../rtl/issue/ow_issue_ids.sv
tracker.sv
