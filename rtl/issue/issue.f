rtl/issue/ow_issue_first.sv
rtl/issue/ow_issue_pick.sv
rtl/issue/ow_issue_ids.sv
rtl/issue/ow_issue_ctx.sv
rtl/issue/ow_issue_wdata.sv
rtl/issue/ow_issue.sv
