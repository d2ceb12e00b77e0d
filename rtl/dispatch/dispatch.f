rtl/dispatch/jm_dispatch_slice.sv
rtl/dispatch/jm_dispatch.sv
