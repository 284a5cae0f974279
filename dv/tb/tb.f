dv/tb/osd_apb_if.sv
dv/tb/osd_port_if.sv
dv/tb/osd_tb_pkg.sv
dv/tb/osd_demap_probe.sv
dv/tb/osd_cpr_probe.sv
dv/tb/osd_mimo_probe.sv
dv/tb/osd_tr_probe.sv
dv/tb/osd_ctx_probe.sv
dv/tb/osd_upd_probe.sv
dv/tb/osd_acq_probe.sv
dv/tb/osd_cover.sv
dv/tb/osd_stream_dump.sv
dv/tb/tb_osd.sv
dv/model/cpp/osd_dpi.cpp
dv/model/cpp/osd_lane.cpp
dv/model/cpp/osd_top_model.cpp
dv/model/cpp/osd_regs_model.cpp
dv/model/cpp/osd_demap_model.cpp
dv/model/cpp/osd_cpr_model.cpp
dv/model/cpp/osd_mimo_model.cpp
dv/model/cpp/osd_tr_model.cpp
dv/model/cpp/osd_frame.cpp
dv/model/cpp/osd_ctx_model.cpp
dv/model/cpp/osd_upd_model.cpp
dv/model/cpp/osd_acq_model.cpp
