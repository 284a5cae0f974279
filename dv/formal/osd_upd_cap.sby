# =============================================================================
# osd_upd_cap.sby : engine capture buffer isolation and pairing proofs
# =============================================================================
# Paths are relative to the repository root, where sby is started.

[tasks]
iso
pair
pair_jump

[options]
iso: mode prove
iso: depth 4
pair: mode prove
pair: depth 12
pair_jump: mode prove
pair_jump: depth 12

[engines]
smtbmc bitwuzla

[script]
iso: read_slang -D FORMAL -D SYNTHESIS -I . osd_pkg.sv osd_ram_1r1w.sv osd_upd_cap.sv fv_osd_upd_cap.sv --top fv_osd_upd_cap -G SLOT_CYCLES=2 -G LEAD=2 -G ISO=1 -G MODE=0
pair: read_slang -D FORMAL -D SYNTHESIS -I . osd_pkg.sv osd_ram_1r1w.sv osd_upd_cap.sv fv_osd_upd_cap.sv --top fv_osd_upd_cap -G SLOT_CYCLES=2 -G LEAD=2 -G MODE=1
pair_jump: read_slang -D FORMAL -D SYNTHESIS -I . osd_pkg.sv osd_ram_1r1w.sv osd_upd_cap.sv fv_osd_upd_cap.sv --top fv_osd_upd_cap -G SLOT_CYCLES=2 -G LEAD=2 -G MODE=2
prep -top fv_osd_upd_cap

[files]
rtl/osd_pkg.sv
rtl/osd_types.svh
rtl/osd_ram_1r1w.sv
rtl/osd_upd_cap.sv
dv/formal/fv_osd_upd_cap.sv
