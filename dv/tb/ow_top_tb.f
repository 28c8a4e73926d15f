-f rtl/ow_top.f
-f rtl/checkers/checkers.f
-f dv/models/macros.f
