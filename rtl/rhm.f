-f rtl/rhm_sources.f
