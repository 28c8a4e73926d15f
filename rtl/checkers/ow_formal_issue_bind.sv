// ============================================================================
// ow_formal_issue_bind.sv : binds the free list ownership checker
// ============================================================================

bind ow_issue_ids ow_formal_tracker #(
    .IDS(IDS)
) u_formal_tracker (
    .clk      (clk),
    .rst_n    (rst_n),
    .take     (take),
    .available(available),
    .take_id  (take_id),
    .give     (give),
    .give_id  (give_id),
    .full     (full),
    .count    (count_q),
    .head     (head),
    .tail     (tail),
    .entries  (entries)
);
