rtl/seq/ow_seq_pkg.sv
rtl/seq/ow_seq_loop.sv
rtl/seq/ow_seq_walk.sv
rtl/seq/ow_seq_fetch.sv
rtl/seq/ow_seq_emit.sv
rtl/seq/ow_seq.sv
