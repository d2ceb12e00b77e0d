rtl/verdict/jm_verdict.sv
