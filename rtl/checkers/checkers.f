-f rtl/checkers/lib_chk.f
-f rtl/checkers/regs_chk.f
-f rtl/checkers/seq_chk.f
-f rtl/checkers/addr_chk.f
-f rtl/checkers/issue_chk.f
-f rtl/checkers/cmp_chk.f
-f rtl/checkers/fmap_chk.f
-f rtl/checkers/share_chk.f
-f rtl/checkers/formal_chk.f
