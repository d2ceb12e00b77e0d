rtl/dispatch/jm_dispatch_drain.sv
rtl/dispatch/jm_dispatch_stage.sv
rtl/dispatch/jm_dispatch_desc.sv
rtl/dispatch/jm_dispatch_slice.sv
rtl/dispatch/jm_dispatch.sv
