-F pkg/files.f
-F lib/files.f
-F lib/files_age.f
-F lib/files_rs.f
-F axi/files.f
-F txq/files.f
-F cmd/files.f
-F dp/files.f
-F refresh/files.f
-F pwr/files.f
-F cfg/files_csr.f
-F cfg/files_recfg.f
-F train/files.f
-F top/files.f
