rtl/engine/jm_engine.sv
