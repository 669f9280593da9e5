+define+FL_MACROS
-f rtl/common/macros.f
-f dv/unit/fl_common/files.f
dv/unit/fl_common_macros/tb_fl_common_macros.sv
