#!/usr/bin/env bash
# =============================================================================
# mutants_equiv.sh : run the equivalence proof of one mutant row
# =============================================================================
#
# Usage: scripts/mutants_equiv.sh ID RESULT_DIR
#
# The proof dv/mutants/equiv/ID.eqy or ID.sby names the mutated copy under
# build/equiv/ID, which dv/mutants/equiv/apply_row.sh writes with the
# arguments given in the proof's header. The row counts as equivalent only
# when the tool ends with DONE (PASS).

set -u -o pipefail

id=$1
result_dir=$2/$id
mkdir -p "$result_dir"
unit=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/mutants.tsv)

proof=$(ls dv/mutants/equiv/"$id".eqy dv/mutants/equiv/"$id".sby 2> /dev/null | head -n 1)
if [[ -z $proof ]]; then
    printf '%s\t%s\tsurvived\t0\t0\tno proof file\n' "$id" "$unit" > "$result_dir/result.tsv"
    exit 0
fi

# Copy with the row applied, as the proof header gives it
args=$(sed -n "s#^\#   dv/mutants/equiv/apply_row.sh $id ##p" "$proof" | head -n 1)
rm -rf "build/equiv/$id"
start=$(date +%s)
status=survived
if dv/mutants/equiv/apply_row.sh "$id" $args > "$result_dir/apply.log" 2>&1; then
    case $proof in
        *.eqy) eqy -f -j 1 -d "build/equiv/$id/eqy" "$proof" > "$result_dir/proof.log" 2>&1 ;;
        *.sby) sby -f -d "build/equiv/$id/sby" "$proof" > "$result_dir/proof.log" 2>&1 ;;
    esac
    if grep -q "DONE (PASS" "$result_dir/proof.log"; then
        status=equivalent
    fi
fi
secs=$(($(date +%s) - start))
printf '%s\t%s\t%s\t0\t%s\t%s\n' "$id" "$unit" "$status" "$secs" "$proof" > "$result_dir/result.tsv"
cat "$result_dir/result.tsv"
