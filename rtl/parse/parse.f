rtl/parse/jm_crc32c.sv
rtl/parse/jm_parse_port.sv
rtl/parse/jm_parse.sv
