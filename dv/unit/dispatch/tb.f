-f rtl/common/common.f
-f rtl/dispatch/dispatch.f
dv/unit/dispatch/tb_dispatch.sv
