-f rtl/common/common.f
-f rtl/flowctx/flowctx.f
dv/formal/flowctx/jm_flowctx_shadow.sv
dv/formal/flowctx/jm_flowctx_entries.sv
dv/formal/flowctx/jm_flowctx_slice_sva.sv
dv/formal/flowctx/jm_flowctx_sva.sv
dv/formal/flowctx/tb_flowctx_sva.sv
