# =============================================================================
# osd_ctx_iso.sby : osd_ctx context isolation miter proofs
# =============================================================================
# Paths are relative to the repository root, where sby is started. SYNTHESIS
# leaves out the units' own simulation checks, which use implications.

[tasks]
nsc2
nsc4

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
nsc2: read_slang -D FORMAL -D SYNTHESIS osd_pkg.sv osd_ctx_sched.sv osd_ctx_fsm.sv osd_ctx.sv fv_osd_ctx_iso.sv --top fv_osd_ctx_iso -G NSC=2 -G SLOT_CYCLES=1 -G LEAD=2 -G ISO=0
nsc4: read_slang -D FORMAL -D SYNTHESIS osd_pkg.sv osd_ctx_sched.sv osd_ctx_fsm.sv osd_ctx.sv fv_osd_ctx_iso.sv --top fv_osd_ctx_iso -G NSC=4 -G SLOT_CYCLES=2 -G LEAD=3 -G ISO=2
prep -top fv_osd_ctx_iso

[files]
rtl/osd_pkg.sv
rtl/osd_ctx_sched.sv
rtl/osd_ctx_fsm.sv
rtl/osd_ctx.sv
dv/formal/fv_osd_ctx_iso.sv
