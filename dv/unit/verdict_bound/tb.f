+define+TB_RELEASE_BOUND
-f rtl/common/common.f
-f rtl/verdict/verdict.f
dv/unit/verdict/tb_verdict.sv
dv/unit/verdict_bound/tb_verdict_bound.sv
