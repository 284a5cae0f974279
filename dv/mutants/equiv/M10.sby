# =============================================================================
# M10.sby : row M10 of the mutant table is equivalent
# =============================================================================
# Row M10 resets hist_new of osd_cpr_window to 1 instead of 0. hist_new only
# feeds w1_valid together with line_valid[0], which is reset to 0, so the
# first cycle after reset still gives no window, and from then on hist_new
# follows hist_write in both copies. The script first checks on the netlist
# that out_valid is the only output of either copy in the fan-out of
# hist_new. All other outputs therefore have the same cone in both copies,
# and the miter proves out_valid equal from reset. Run from the repository
# root:
#   dv/mutants/equiv/apply_row.sh M10 build/equiv/M10 osd_cpr_window_mutant
#   sby -f -d build/equiv/M10/sby dv/mutants/equiv/M10.sby

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL osd_pkg.sv osd_cpr_trig_pkg.sv osd_cpr_metric.sv osd_cpr_window.sv --top osd_cpr_window
prep -top osd_cpr_window
chformal -remove
select -assert-count 1 w:hist_new %co* o:* %i
select -assert-count 1 w:hist_new %co* o:out_valid %i
design -reset
read_slang -D FORMAL osd_pkg.sv osd_cpr_trig_pkg.sv osd_cpr_metric.sv osd_cpr_window_mutant.sv --top osd_cpr_window_mutant
prep -top osd_cpr_window_mutant
chformal -remove
select -assert-count 1 w:hist_new %co* o:* %i
select -assert-count 1 w:hist_new %co* o:out_valid %i
design -reset
read_slang -D FORMAL osd_pkg.sv osd_cpr_trig_pkg.sv osd_cpr_metric.sv osd_cpr_window.sv osd_cpr_window_mutant.sv M10_miter.sv --top equiv_osd_cpr_window_miter
prep -top equiv_osd_cpr_window_miter
chformal -remove a:src=osd_cpr_window*

[files]
rtl/osd_pkg.sv
rtl/osd_cpr_trig_pkg.sv
rtl/osd_cpr_metric.sv
rtl/osd_cpr_window.sv
build/equiv/M10/rtl/osd_cpr_window_mutant.sv
dv/mutants/equiv/M10_miter.sv
