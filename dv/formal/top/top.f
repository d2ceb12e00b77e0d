dv/formal/cells/jm_cells_shadow.sv
dv/formal/cells/jm_cells_sva.sv
dv/formal/dispatch/jm_dispatch_shadow.sv
dv/formal/dispatch/jm_dispatch_sva.sv
dv/formal/verdict/jm_verdict_shadow.sv
dv/formal/verdict/jm_verdict_sva.sv
dv/formal/top/jm_top_bind.sv
