rtl/checkers/ow_issue_chk.sv
rtl/checkers/ow_issue_chk_ids.sv
rtl/checkers/ow_issue_chk_bind.sv
rtl/checkers/ow_issue_chk_ctx.sv
rtl/checkers/ow_issue_chk_wdata.sv
rtl/checkers/ow_issue_chk_returns.sv
