rtl/engine/jm_engine_pkg.sv
rtl/engine/jm_engine_alu.sv
rtl/engine/jm_engine_regs.sv
rtl/engine/jm_engine_control.sv
rtl/engine/jm_engine_exec.sv
rtl/engine/jm_engine_issue.sv
rtl/engine/jm_engine_retire.sv
rtl/engine/jm_engine.sv
