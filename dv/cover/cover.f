dv/cover/jm_cover_top.sv
dv/cover/jm_cover_engine.sv
dv/cover/jm_cover_flowctx.sv
dv/cover/jm_cover_bank.sv
dv/cover/jm_cover_binds.sv
