+define+RHM_NO_QUAR
+define+RHM_NO_PRAC
-f rtl/rhm_sources.f
