// PE regulator unit testbench with 16 flows, so a scrubber sweep fits a short run
+define+TB_PE_SMALL
-f dv/regulator/tb_pe_regulator.f
