+define+RHM_CFG_REDUCED
+define+RHM_CFG_LAYOUT
