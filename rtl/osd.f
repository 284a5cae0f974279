rtl/osd_pkg.sv
rtl/osd_frame_pkg.sv
rtl/osd_sincos_pkg.sv
rtl/osd_cpr_trig_pkg.sv
rtl/osd_cpr_pkg.sv
rtl/osd_demap_log_pkg.sv
rtl/osd_acq_twiddle_pkg.sv
rtl/osd_acq_pkg.sv
rtl/osd_upd_pkg.sv
rtl/osd_mimo_pkg.sv
rtl/osd_ram_1r1w.sv
rtl/osd_rst_sync.sv
rtl/osd_tr_nco.sv
rtl/osd_tr_buf.sv
rtl/osd_tr_interp.sv
rtl/osd_tr_tree.sv
rtl/osd_tr_ted.sv
rtl/osd_tr_det.sv
rtl/osd_tr_cordic.sv
rtl/osd_tr_loop.sv
rtl/osd_tr.sv
rtl/osd_mimo_hist.sv
rtl/osd_mimo_slice.sv
rtl/osd_mimo_rot.sv
rtl/osd_mimo_rot_upd.sv
rtl/osd_mimo.sv
rtl/osd_cpr_metric.sv
rtl/osd_cpr_window.sv
rtl/osd_cpr_phase.sv
rtl/osd_cpr_out.sv
rtl/osd_cpr_repair.sv
rtl/osd_cpr_track.sv
rtl/osd_cpr.sv
rtl/osd_demap_sym.sv
rtl/osd_demap_db.sv
rtl/osd_demap_acc.sv
rtl/osd_demap_gain.sv
rtl/osd_demap.sv
rtl/osd_lane.sv
rtl/osd_upd_sum.sv
rtl/osd_upd_cap.sv
rtl/osd_upd_out.sv
rtl/osd_upd_err.sv
rtl/osd_upd_lane.sv
rtl/osd_upd_grad.sv
rtl/osd_upd_rot.sv
rtl/osd_upd_cmd.sv
rtl/osd_upd_post.sv
rtl/osd_upd.sv
rtl/osd_acq_div.sv
rtl/osd_acq_cmul.sv
rtl/osd_acq_sdf.sv
rtl/osd_acq_fft.sv
rtl/osd_acq_corr.sv
rtl/osd_acq_hdr.sv
rtl/osd_acq_quad.sv
rtl/osd_acq_foe.sv
rtl/osd_acq_sing.sv
rtl/osd_acq.sv
rtl/osd_ctx_sched.sv
rtl/osd_ctx_fsm.sv
rtl/osd_ctx.sv
rtl/osd_regs.sv
rtl/osd_top.sv
