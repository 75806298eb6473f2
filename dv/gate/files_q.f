+define+ION_BUILD_Q
+define+ION_NETLIST
-f dv/gate/files.f
