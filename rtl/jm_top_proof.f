-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/pktbuf/pktbuf.f
-f rtl/parse/parse.f
-f rtl/tcam/tcam.f
-f rtl/engine/engine.f
-f rtl/window/window.f
-f rtl/flowctx/flowctx.f
-f rtl/dispatch/dispatch.f
-f rtl/verdict/verdict.f
-f rtl/capdma/capdma.f
-f rtl/csr/csr.f
rtl/jm_top.sv
rtl/jm_top_proof.sv
