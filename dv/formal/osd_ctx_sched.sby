# =============================================================================
# osd_ctx_sched.sby : scheduler reservation, cap and service proofs
# =============================================================================
# Paths are relative to the repository root, where sby is started.

[tasks]
nsc2
nsc3
nsc4

[options]
mode prove
depth 40

[engines]
smtbmc yices

[script]
nsc2: read_slang -D FORMAL osd_pkg.sv osd_ctx_sched.sv formal_osd_ctx_sched.sv --top formal_osd_ctx_sched -G NSC=2 -G SLOT_CYCLES=1 -G LEAD=2
nsc3: read_slang -D FORMAL osd_pkg.sv osd_ctx_sched.sv formal_osd_ctx_sched.sv --top formal_osd_ctx_sched -G NSC=3 -G SLOT_CYCLES=2 -G LEAD=3
nsc4: read_slang -D FORMAL osd_pkg.sv osd_ctx_sched.sv formal_osd_ctx_sched.sv --top formal_osd_ctx_sched -G NSC=4 -G SLOT_CYCLES=1 -G LEAD=4
prep -top formal_osd_ctx_sched

[files]
rtl/osd_pkg.sv
rtl/osd_ctx_sched.sv
dv/unit/osd_ctx/formal_osd_ctx_sched.sv
