+define+GD_NUM_PORTS=5
+define+GD_FLIT_BYTES=64
+define+GD_CELLS=128
+define+GD_NUM_VLS=4
+define+GD_UC_ENTRIES=256
+define+GD_MC_GROUPS=64
-f dv/unit/csr/tb_csr.f
