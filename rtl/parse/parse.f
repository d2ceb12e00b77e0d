rtl/parse/jm_parse.sv
