dv/formal/osd_mimo_sva.sv
