-f rtl/common/common.f
-f rtl/engine/engine.f
-f rtl/window/window.f
dv/unit/engine/tb_engine.sv
