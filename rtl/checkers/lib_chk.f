rtl/checkers/ow_chk_handshake.sv
rtl/checkers/ow_chk_queue.sv
rtl/checkers/ow_lib_chk_eb.sv
rtl/checkers/ow_lib_chk_fifo.sv
rtl/checkers/ow_lib_chk_fork.sv
