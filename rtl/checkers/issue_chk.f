rtl/checkers/ow_issue_chk.sv
rtl/checkers/ow_issue_chk_ids.sv
rtl/checkers/ow_issue_chk_bind.sv
