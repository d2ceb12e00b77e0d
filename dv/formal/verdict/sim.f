-f rtl/common/common.f
-f rtl/verdict/verdict.f
dv/formal/verdict/jm_verdict_shadow.sv
dv/formal/verdict/jm_verdict_sva.sv
dv/formal/verdict/tb_verdict_sva.sv
