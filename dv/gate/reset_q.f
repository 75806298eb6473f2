+define+ION_BUILD_Q
-f dv/gate/reset.f
