rtl/dispatch/jm_dispatch.sv
