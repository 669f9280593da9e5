+define+FL_BUILD_REDUCED
-f rtl/fl_fic.f
