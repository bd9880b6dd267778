-f syn/central_syn.f
-f rtl/comb/files.f
