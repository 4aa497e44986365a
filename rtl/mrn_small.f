+define+MRN_BUILD_SMALL
-f rtl/mrn_src.f
-f rtl/common/copy.f
