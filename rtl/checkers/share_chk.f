rtl/checkers/ow_share_chk.sv
rtl/checkers/ow_share_chk_bind.sv
rtl/checkers/ow_share_chk_frag.sv
rtl/checkers/ow_share_chk_frag_local.sv
rtl/checkers/ow_share_chk_frag_track.sv
rtl/checkers/ow_share_chk_firewall.sv
rtl/checkers/ow_share_chk_stage.sv
