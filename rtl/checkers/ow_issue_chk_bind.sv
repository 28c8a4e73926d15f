// ============================================================================
// ow_issue_chk_bind.sv : binds the issue checker
// ============================================================================

bind ow_issue ow_issue_chk u_issue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .halt      (halted),
    .issue_idle(run.issue_idle),
    .ar_pick   (ar_pick),
    .aw_pick   (aw_pick),
    .head_valid(head_valid),
    .fence_wait(fence_wait),
    .row_wait  (row_wait),
    .step_valid(step.valid),
    .step_ready(step.ready),
    .step_data (step.step),
    .ar_valid  (axi.ar_valid),
    .ar_ready  (axi.ar_ready),
    .ar_id     (axi.ar_id),
    .ar_addr   (axi.ar_addr),
    .aw_valid  (axi.aw_valid),
    .aw_ready  (axi.aw_ready),
    .aw_id     (axi.aw_id),
    .aw_addr   (axi.aw_addr),
    .w_valid   (axi.w_valid),
    .w_ready   (axi.w_ready),
    .w_data    (axi.w_data),
    .w_check   (axi.w_check),
    .r_valid   (axi.r_valid),
    .r_ready   (axi.r_ready),
    .r_id      (axi.r_id),
    .b_valid   (axi.b_valid),
    .b_ready   (axi.b_ready),
    .b_id      (axi.b_id),
    .ret_ready (ret.ready)
);

bind ow_issue_ids ow_issue_chk_ids #(
    .IDS(IDS)
) u_ids_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .take     (take),
    .available(available),
    .give     (give),
    .full     (full),
    .head     (head),
    .tail     (tail),
    .count    (count_q)
);
