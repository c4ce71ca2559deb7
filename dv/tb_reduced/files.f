+define+EVB_BUILD_REDUCED
-f dv/tb/files.f
