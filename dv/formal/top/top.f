dv/formal/cells/jm_cells_shadow.sv
dv/formal/cells/jm_cells_sva.sv
dv/formal/dispatch/jm_dispatch_shadow.sv
dv/formal/dispatch/jm_dispatch_sva.sv
dv/formal/verdict/jm_verdict_shadow.sv
dv/formal/verdict/jm_verdict_sva.sv
dv/formal/bank/jm_bank_update_shadow.sv
dv/formal/bank/jm_bank_search_shadow.sv
dv/formal/bank/jm_bank_store_shadow.sv
dv/formal/bank/jm_bank_engine_sva.sv
dv/formal/bank/jm_bank_csr_sva.sv
dv/formal/bank/jm_bank_tcam_sva.sv
dv/formal/top/jm_top_bind.sv
