rtl/pktbuf/jm_pktbuf.sv
