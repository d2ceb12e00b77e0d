-f rtl/common/common.f
-f rtl/flowctx/flowctx.f
-f rtl/dispatch/dispatch.f
dv/unit/flowctx/tb_flowctx.sv
