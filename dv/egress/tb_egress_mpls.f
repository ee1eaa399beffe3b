// Egress testbench in the MPLS-only build
+define+GT_MPLS_ONLY
-f dv/egress/tb_egress.f
