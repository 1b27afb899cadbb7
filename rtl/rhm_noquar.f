+define+RHM_NO_QUAR
-f rtl/rhm_sources.f
