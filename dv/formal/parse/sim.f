-f rtl/common/common.f
-f rtl/parse/parse.f
dv/formal/parse/jm_parse_shadow.sv
dv/formal/parse/jm_parse_sva.sv
dv/formal/parse/tb_parse_sva.sv
