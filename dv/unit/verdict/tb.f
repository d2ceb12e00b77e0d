-f rtl/common/common.f
-f rtl/verdict/verdict.f
dv/unit/verdict/tb_verdict.sv
