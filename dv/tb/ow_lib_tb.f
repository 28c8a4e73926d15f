-f rtl/lib/lib.f
-f rtl/checkers/lib_chk.f
-f dv/models/macros.f
dv/tb/ow_lib_tb.sv
