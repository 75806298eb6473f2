+define+ION_BUILD_Q
-f dv/unit/stream/files.f
