rtl/checkers/ow_formal_tracker.sv
rtl/checkers/ow_formal_wait.sv
rtl/checkers/ow_formal_wait_port.sv
rtl/checkers/ow_formal_route.sv
rtl/checkers/ow_formal_issue_bind.sv
rtl/checkers/ow_formal_share_bind.sv
rtl/checkers/ow_formal_wait_port_bind.sv
