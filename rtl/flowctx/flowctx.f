rtl/flowctx/jm_flowctx.sv
