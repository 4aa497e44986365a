+define+MRN_BUILD_LARGE
-f rtl/mrn_src.f
-f rtl/common/copy.f
