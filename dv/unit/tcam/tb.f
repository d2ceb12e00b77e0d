-f rtl/common/common.f
-f rtl/tcam/tcam.f
dv/unit/tcam/tb_tcam.sv
