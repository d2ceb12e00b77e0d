+define+SYNTHESIS
-f rtl/common/common.f
-f rtl/common/macros/macros.f
dv/unit/common/tb_common.sv
dv/unit/common_macro/tb_common_macro.sv
