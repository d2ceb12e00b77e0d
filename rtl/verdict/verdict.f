rtl/verdict/jm_verdict_pkg.sv
rtl/verdict/jm_verdict_input.sv
rtl/verdict/jm_verdict.sv
