-f rtl/common/common.f
rtl/pktbuf/jm_pktbuf_release.sv
dv/formal/release/jm_release_shadow.sv
dv/formal/release/jm_release_sva.sv
dv/formal/release/tb_release_sva.sv
