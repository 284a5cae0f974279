# =============================================================================
# osd_mimo_bank.sby : osd_mimo tap bank swap proofs
# =============================================================================
# Paths are relative to the repository root, where sby is started.

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . osd_pkg.sv osd_mimo_pkg.sv osd_ram_1r1w.sv osd_mimo_hist.sv osd_mimo_slice.sv osd_mimo_rot.sv osd_mimo_rot_upd.sv osd_mimo.sv fv_osd_mimo_bank.sv --top fv_osd_mimo_bank
prep -top fv_osd_mimo_bank

[files]
rtl/osd_pkg.sv
rtl/osd_types.svh
rtl/osd_mimo_pkg.sv
rtl/osd_ram_1r1w.sv
rtl/osd_mimo_hist.sv
rtl/osd_mimo_slice.sv
rtl/osd_mimo_rot.sv
rtl/osd_mimo_rot_upd.sv
rtl/osd_mimo.sv
dv/unit/osd_mimo/formal/fv_osd_mimo_bank.sv
