rtl/osd_pkg.sv
rtl/osd_frame_pkg.sv
rtl/osd_sincos_pkg.sv
rtl/osd_demap_log_pkg.sv
rtl/osd_rst_sync.sv
rtl/osd_tr_nco.sv
rtl/osd_tr_buf.sv
rtl/osd_tr_interp.sv
rtl/osd_tr_loop.sv
rtl/osd_tr.sv
rtl/osd_mimo.sv
rtl/osd_cpr.sv
rtl/osd_demap_sym.sv
rtl/osd_demap_db.sv
rtl/osd_demap_acc.sv
rtl/osd_demap.sv
rtl/osd_lane.sv
rtl/osd_upd.sv
rtl/osd_acq.sv
rtl/osd_ctx_sched.sv
rtl/osd_ctx_fsm.sv
rtl/osd_ctx.sv
rtl/osd_regs.sv
rtl/osd_top.sv
