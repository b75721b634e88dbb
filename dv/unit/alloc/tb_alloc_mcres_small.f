+define+GD_NUM_PORTS=4
+define+GD_FLIT_BYTES=64
+define+GD_CELLS=64
+define+GD_NUM_VLS=2
+define+GD_UC_ENTRIES=64
+define+GD_MC_GROUPS=16
-f dv/unit/alloc/tb_alloc_mcres.f
