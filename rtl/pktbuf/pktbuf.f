rtl/pktbuf/jm_cell_list.sv
rtl/pktbuf/jm_pktbuf_resolve.sv
rtl/pktbuf/jm_pktbuf_reader.sv
rtl/pktbuf/jm_pktbuf_capture.sv
rtl/pktbuf/jm_pktbuf_release.sv
rtl/pktbuf/jm_pktbuf.sv
