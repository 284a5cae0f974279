#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : apply one mutant to a copy and run its test
# =============================================================================
#
# Usage: scripts/mutants_run.sh ID [TABLE]
#        scripts/mutants_run.sh --baseline UNIT
#
# Table rows are deliberate test bugs, so the row is applied to a copy of rtl/
# in $MUT_BUILD/ID/rtl and never to rtl/ itself. The outcome (killed,
# survived, build-error, timeout or line-gone) goes to $MUT_BUILD/ID/result.tsv.
# A baseline applies nothing and must survive.

set -u -o pipefail

REPO=$(cd "$(dirname "$0")/.." && pwd)
MUT_BUILD=${MUT_BUILD:-build/mut}
MUT_JOBS=${MUT_JOBS:-1}
MUT_TIMEOUT=${MUT_TIMEOUT:-600}
MUT_BUILD_TIMEOUT=${MUT_BUILD_TIMEOUT:-1200}
MUT_CFLAGS=${MUT_CFLAGS:--O0}
VERILATOR=${VERILATOR:-verilator}
PYTHON=${PYTHON:-python3}

cd "$REPO" || exit 2

# -----------------------------------------------------------------------------
# Row lookup
# -----------------------------------------------------------------------------
if [[ $# -ge 2 && $1 == --baseline ]]; then
    id="base-$2"
    unit=$2
    file="" line="" old="" new=""
    test="unit-$2"
elif [[ $# -ge 1 && $1 != -* ]]; then
    id=$1
    table=${2:-dv/mutants/mutants.tsv}
    row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
    if [[ -z $row ]]; then
        echo "mutants_run: no row $id in $table" >&2
        exit 2
    fi
    IFS=$'\t' read -r _ unit file line _ _ old new test <<<"$row"
else
    sed -n '6,7p' "$0" | sed 's/^# //' >&2
    exit 2
fi

if [[ $test != unit-* ]]; then
    echo "mutants_run: test $test is not a unit test" >&2
    exit 2
fi
tb_unit=${test#unit-}
tb_dir=dv/unit/$tb_unit
if [[ ! -f $tb_dir/tb_$tb_unit.sv ]]; then
    echo "mutants_run: no testbench $tb_dir/tb_$tb_unit.sv" >&2
    exit 2
fi

dir=$MUT_BUILD/$id
rm -rf "$dir"
mkdir -p "$dir"
cp -r rtl "$dir/rtl"
ln -s "$REPO/dv" "$dir/dv"

record() {
    local status=$1 build_s=$2 run_s=$3 detail=$4
    if [[ ${applied:-} == moved* ]]; then
        detail="$detail (line moved to ${applied#moved })"
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$status" "$build_s" \
        "$run_s" "$detail" >"$dir/result.tsv"
    cat "$dir/result.tsv"
    exit 0
}

# -----------------------------------------------------------------------------
# Apply the row to the copy
# -----------------------------------------------------------------------------
if [[ -n $file ]]; then
    applied=$("$PYTHON" - "$dir/$file" "$line" "$old" "$new" <<'EOF'
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]


def unescape(text):
    return text.replace("\\t", "\t").replace("\\\\", "\\")


old, new = unescape(old), unescape(new)
lines = open(path).read().split("\n")
target = None
if 1 <= number <= len(lines) and lines[number - 1].strip() == old:
    target = number
else:
    found = [n for n, text in enumerate(lines, 1) if text.strip() == old]
    if len(found) == 1:
        target = found[0]
if target is None:
    print("line-gone")
    sys.exit(0)
text = lines[target - 1]
indent = text[:len(text) - len(text.lstrip())]
lines[target - 1] = indent + new
open(path, "w").write("\n".join(lines))
print("moved" if target != number else "applied", target)
EOF
    )
    if [[ $applied == line-gone ]]; then
        record line-gone 0 0 "old text not found in $file"
    fi
    diff -u "$file" "$dir/$file" >"$dir/mutant.diff"
    if [[ $(grep -c '^[-+][^-+]' "$dir/mutant.diff") -ne 2 ]]; then
        record build-error 0 0 "mutant does not change exactly one line"
    fi
fi

# -----------------------------------------------------------------------------
# Build against the copy, with the Makefile's unit-test flags
# -----------------------------------------------------------------------------
extra=()
if [[ -f $tb_dir/extra.f ]]; then
    extra=(-f "$tb_dir/extra.f")
fi
start=$(date +%s)
(
    cd "$dir" &&
        timeout "$MUT_BUILD_TIMEOUT" "$VERILATOR" --binary --timing --assert \
            -Irtl -Wall -Wno-fatal --x-assign unique --x-initial unique -O2 \
            --coverage-line --coverage-user -CFLAGS "$MUT_CFLAGS" --output-groups 2 --build-jobs "$MUT_JOBS" -Mdir obj \
            -f rtl/osd.f "${extra[@]}" "$tb_dir/tb_$tb_unit.sv" \
            --top-module "tb_$tb_unit" -o "Vtb_$tb_unit"
) >"$dir/build.log" 2>&1
build_rc=$?
build_s=$(($(date +%s) - start))
if [[ $build_rc -eq 124 ]]; then
    record timeout "$build_s" 0 "build stopped after $MUT_BUILD_TIMEOUT s"
elif [[ $build_rc -ne 0 ]]; then
    record build-error "$build_s" 0 \
        "$(grep -m1 -E '%Error|error:' "$dir/build.log" | cut -c1-160)"
fi

# -----------------------------------------------------------------------------
# Run, with the Makefile's plusargs
# -----------------------------------------------------------------------------
start=$(date +%s)
(
    cd "$dir/obj" &&
        timeout "$MUT_TIMEOUT" "./Vtb_$tb_unit" +verilator+rand+reset+2 \
            +verilator+seed+1
) >"$dir/run.log" 2>&1
run_rc=$?
run_s=$(($(date +%s) - start))

if [[ $run_rc -eq 124 ]]; then
    record timeout "$build_s" "$run_s" "run stopped after $MUT_TIMEOUT s"
elif [[ $run_rc -eq 0 ]] && grep -q '^TEST PASSED' "$dir/run.log"; then
    record survived "$build_s" "$run_s" "TEST PASSED"
else
    reason=$(grep -m1 -iE 'mismatch|error|fail|fatal|watchdog|assert' \
        "$dir/run.log" | tr -s '\t ' ' ' | sed 's/^ //' | cut -c1-160)
    record killed "$build_s" "$run_s" "${reason:-exit code $run_rc}"
fi
