+define+ION_BUILD_Q
-f dv/unit/vermgr/files.f
