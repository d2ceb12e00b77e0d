rtl/flowctx/jm_flowctx_pkg.sv
rtl/flowctx/jm_flowctx_fill.sv
rtl/flowctx/jm_flowctx_mem.sv
rtl/flowctx/jm_flowctx_issue.sv
rtl/flowctx/jm_flowctx_pick.sv
rtl/flowctx/jm_flowctx_sets.sv
rtl/flowctx/jm_flowctx_decide.sv
rtl/flowctx/jm_flowctx_data.sv
rtl/flowctx/jm_flowctx_context.sv
rtl/flowctx/jm_flowctx_slice.sv
rtl/flowctx/jm_flowctx.sv
