-f rtl/common/common.f
-f rtl/dispatch/dispatch.f
dv/formal/dispatch/jm_dispatch_shadow.sv
dv/formal/dispatch/jm_dispatch_sva.sv
dv/formal/dispatch/tb_dispatch_sva.sv
