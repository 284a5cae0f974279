#!/usr/bin/env bash
# =============================================================================
# apply_row.sh : copy one RTL file with a table row applied
# =============================================================================
#
# Usage: dv/mutants/equiv/apply_row.sh ID OUTDIR [MODULE]
#
# Writes OUTDIR/<file> with the row's old text replaced by its new text, the
# same edit as scripts/mutants_run.sh, so eqy can compare it with rtl/. With
# MODULE the module is renamed and the copy is named MODULE.sv, so a miter
# can hold both copies.

set -eu -o pipefail

id=$1
out=$2
rename=${3:-}
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
    echo "apply_row: no row $id in $table" >&2
    exit 2
fi
IFS=$'\t' read -r _ _ file line _ _ old new _ <<<"$row"

dst=$out/$file
if [[ -n $rename ]]; then
    dst=$out/$(dirname "$file")/$rename.sv
fi
mkdir -p "$(dirname "$dst")"
python3 - "$file" "$dst" "$line" "$old" "$new" "$rename" <<'PY'
import re
import sys

src, dst, number, old, new, rename = sys.argv[1:7]
number = int(number)
lines = open(src).read().split("\n")
if not (1 <= number <= len(lines) and lines[number - 1].strip() == old):
    found = [n for n, text in enumerate(lines, 1) if text.strip() == old]
    if len(found) != 1:
        sys.exit(f"apply_row: old text of the row not found once in {src}")
    number = found[0]
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
if rename:
    heads = [n for n, text in enumerate(lines) if re.match(r"module\s+\w+\s*$", text)]
    if len(heads) != 1:
        sys.exit(f"apply_row: no single module header in {src}")
    lines[heads[0]] = f"module {rename}"
open(dst, "w").write("\n".join(lines))
PY
diff "$file" "$dst" || true
