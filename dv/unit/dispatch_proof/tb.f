+define+TB_PROOF
-f rtl/common/common.f
-f rtl/dispatch/dispatch.f
dv/unit/dispatch/tb_dispatch.sv
dv/unit/dispatch_proof/tb_dispatch_proof.sv
