-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/window/window.f
-f rtl/engine/engine.f
-f rtl/tcam/tcam.f
dv/formal/bank/jm_bank_update_shadow.sv
dv/formal/bank/jm_bank_search_shadow.sv
dv/formal/bank/jm_bank_store_shadow.sv
dv/formal/bank/jm_bank_engine_sva.sv
dv/formal/bank/jm_bank_csr_sva.sv
dv/formal/bank/jm_bank_tcam_sva.sv
dv/formal/bank/tb_bank_sva.sv
