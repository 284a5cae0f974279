dv/formal/osd_upd_cap_sva.sv
