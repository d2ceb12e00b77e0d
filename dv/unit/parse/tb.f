-f rtl/common/common.f
-f rtl/parse/parse.f
dv/unit/parse/tb_parse.sv
