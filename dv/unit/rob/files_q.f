+define+ION_BUILD_Q
-f dv/unit/rob/files.f
