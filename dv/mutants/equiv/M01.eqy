# =============================================================================
# M01.eqy : row M01 of the mutant table is equivalent under the contract
# =============================================================================
# Row M01 drops the reset of the cfg_epoch tag register of osd_tr_interp.
# The tag is defined only with a valid beat, and the register is loaded in
# every cycle that can make the next output valid, so the fault cannot be
# seen. This proof compares osd_tr_interp with the mutated copy through a
# wrapper that qualifies cfg_epoch by valid, all other outputs unchanged.
# Run from the repository root:
#   dv/mutants/equiv/apply_row.sh M01 build/equiv/M01
#   eqy -f -d build/equiv/M01/eqy dv/mutants/equiv/M01.eqy

# The mutant holds the register under reset, which proc reads as an
# asynchronous load of its own output, a loop for the partitioner. The gate
# script checks that exactly that one cell has AD and Q on the register and
# maps the load to a clock-enable term with M01_hold.v.

[gold]
read_slang -I rtl rtl/osd_pkg.sv rtl/osd_tr_interp.sv dv/mutants/equiv/M01_osd_tr_interp.sv --top equiv_osd_tr_interp
prep -top equiv_osd_tr_interp
opt_dff -sat
chformal -remove

[gate]
read_slang -I rtl rtl/osd_pkg.sv build/equiv/M01/rtl/osd_tr_interp.sv dv/mutants/equiv/M01_osd_tr_interp.sv --top equiv_osd_tr_interp
prep -top equiv_osd_tr_interp
opt_dff -sat
select -assert-count 1 t:$aldffe
select -assert-count 1 t:$aldffe %x:+[AD] w:u_interp.out_cfg_epoch_q %i
select -assert-count 1 t:$aldffe %x:+[Q] w:u_interp.out_cfg_epoch_q %i
techmap -map dv/mutants/equiv/M01_hold.v t:$aldffe
select -assert-none t:$aldffe t:$aldff
opt_clean
chformal -remove

# The valid and epoch registers are proved inside the partitions of
# valid_code, because only the qualified pair is defined at the ports.
[match equiv_osd_tr_interp]
gold-nomatch u_interp.out_cfg_epoch_q
gold-nomatch u_interp.out_valid_q
gold-nomatch beat
gold-nomatch u_interp.tr_beat

# The partitions of valid_code hold the mutated register and are pinned to
# sby. The sat strategy passed a copy of this proof with the pair left
# unqualified, which must fail, while sby failed it as required.
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
pin equiv_osd_tr_interp.valid_code.0
pin equiv_osd_tr_interp.valid_code.1
