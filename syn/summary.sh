#!/usr/bin/env bash
# =============================================================================
# summary.sh : cells, run time and slack of one synthesis run
# =============================================================================
set -euo pipefail
out=$1

# Run time and memory
for step in yosys sta; do
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$out/$step.time")
  rss=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$out/$step.time")
  printf '%-6s wall %-10s peak %6d MB\n' "$step" "$wall" $((rss / 1024))
done

# Cells, the last count being the whole design when hierarchy is kept
grep -E '^ +[0-9]+ +[0-9.E+-]+ +cells$|Number of cells' "$out/stat.txt" | tail -n 1 | sed 's/^ */cells  /'
if grep -q '=== design hierarchy ===' "$out/stat.txt"; then
  echo "cells and area per module, submodules included"
  awk '/=== design hierarchy ===/ {on = 1; next}
       on && /^ +[0-9]+ +[0-9.E+-]+ +[^ ]+$/ {printf "  %10d %12s  %s\n", $1, $2, $3; seen = 1; next}
       on && seen && /^ *$/ {exit}' "$out/stat.txt"
fi

# Slack on data pins and outputs
slack=$(grep -m1 -E 'slack \((VIOLATED|MET)\)' "$out/setup_paths.txt" || true)
test -n "$slack" || { echo "no setup path reported" >&2; exit 1; }
echo "setup  $slack"
echo "hold   $(grep -m1 -E 'slack \((VIOLATED|MET)\)' "$out/hold_paths.txt")"
echo "failing data endpoints $(grep -cE 'VIOLATED' "$out/setup_failing_endpoints.txt" || true)"
cat "$out/timing.txt"

# Worst setup paths by register
echo "worst setup paths (slack, start, end)"
python3 "$(dirname "$0")/paths.py" "$out" 10
