+define+ION_BUILD_Q
-f dv/unit/ctrl/files.f
