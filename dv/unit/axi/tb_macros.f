+define+CHW_RAM_MACROS
-F ../../models/files_macros.f
-F tb.f
