# =============================================================================
# M13.eqy : row M13 of the mutant table is equivalent under the contract
# =============================================================================
# Row M13 resets snr_win_pass of osd_demap to 1 instead of 0. The pass flag
# is defined only in the cycle of snr_win_done, and done is reset to 0, so
# the fault cannot be seen. This proof compares osd_demap with the mutated
# copy through a wrapper that qualifies pass by done, all other ports
# unchanged. Run from the repository root:
#   dv/mutants/equiv/apply_row.sh M13 build/equiv/M13
#   eqy -f -d build/equiv/M13/eqy dv/mutants/equiv/M13.eqy

[gold]
read_slang -I rtl rtl/osd_pkg.sv rtl/osd_frame_pkg.sv rtl/osd_demap_log_pkg.sv rtl/osd_demap_sym.sv rtl/osd_demap_db.sv rtl/osd_demap_acc.sv rtl/osd_demap_gain.sv rtl/osd_demap.sv dv/mutants/equiv/M13_osd_demap.sv --top equiv_osd_demap
prep -top equiv_osd_demap
chformal -remove

[gate]
read_slang -I rtl rtl/osd_pkg.sv rtl/osd_frame_pkg.sv rtl/osd_demap_log_pkg.sv rtl/osd_demap_sym.sv rtl/osd_demap_db.sv rtl/osd_demap_acc.sv rtl/osd_demap_gain.sv build/equiv/M13/rtl/osd_demap.sv dv/mutants/equiv/M13_osd_demap.sv --top equiv_osd_demap
prep -top equiv_osd_demap
chformal -remove

# The two registers of the pair are proved inside the partitions of
# win_code, because only the qualified pair is defined at the ports.
[match equiv_osd_demap]
gold-nomatch u_demap.snr_win_pass
gold-nomatch u_demap.snr_win_done
gold-nomatch win_done
gold-nomatch win_pass

# The partitions of win_code hold the mutated register and are pinned to
# sby. The sat strategy passed a copy of this proof with the pair left
# unqualified, which must fail, while sby failed it as required.
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
pin equiv_osd_demap.win_code.0
pin equiv_osd_demap.win_code.1
