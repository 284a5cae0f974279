#!/usr/bin/env bash
# =============================================================================
# summary.sh : size, run time and slack of one synthesis run
# =============================================================================
# The top adds the figures of every unit, counted once per instance, to its
# own glue logic.
set -euo pipefail
out=$1
unit=$(basename "$out")
syn_dir=$(dirname "$out")

# -----------------------------------------------------------------------------
# Run time and memory
# -----------------------------------------------------------------------------
for step in yosys sta; do
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$out/$step.time")
  rss=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$out/$step.time")
  printf 'run     %-6s wall %-10s peak %6d MB\n' "$step" "$wall" $((rss / 1024))
done

# -----------------------------------------------------------------------------
# Size with submodules
# -----------------------------------------------------------------------------
# Cells, area and flops of the design hierarchy, or of the one module. RAM
# macros are cells too, and their bits come from their names (fakeregfile_DxW).
size=$(awk -v top="$unit" '
  /^=== / {module = $2}
  {key = (module == "design") ? "h" : ((module == top) ? "m" : "")}
  key != "" && / cells$/ {cells[key] = $1}
  key != "" && /^ +[0-9]+ +[0-9.E+-]+ +DFF/ {flops[key] += $1}
  key != "" && /^ +[0-9]+ +[0-9.E+-]+ +fake[a-z0-9]*_[0-9]+x[0-9]+$/ {
    split($3, shape, "_"); split(shape[2], dims, "x")
    macros[key] += $1; macro_bits[key] += $1 * dims[1] * dims[2]
  }
  /Chip area for (top )?module/ {gsub(/[^0-9.]/, "", $NF); area = $NF}
  END {
    k = ("h" in cells) ? "h" : "m"
    printf "%d %.1f %d %d %d\n", cells[k], area, flops[k], macros[k], macro_bits[k]
  }' "$out/stat.txt")
read -r cells area flops macros macro_bits <<< "$size"
# Memories built from flops, constant tables left out
flop_ram=$(awk '$1 !~ /rom[.]cc/ {bits += $(NF-1)} END {print bits + 0}' "$out/memories.txt")

# The top: every unit, times its instances in the glue netlist
if [ "$unit" = osd_top ]; then
  for model in "$syn_dir"/*/figures.txt; do
    name=$(basename "$(dirname "$model")")
    [ "$name" = osd_top ] && continue
    count=$(awk -v name="$name" '/^=== design hierarchy ===/ {hier = 1}
      hier && $NF == name && $1 ~ /^[0-9]+$/ {n = $1} END {print n + 0}' "$out/stat.txt")
    [ "$count" -gt 0 ] || continue
    read -r u_cells u_area u_flops u_macros u_macro_bits u_flop_ram < "$model"
    cells=$((cells - count + count * u_cells))
    area=$(echo "$area + $count * $u_area" | bc)
    flops=$((flops + count * u_flops))
    macros=$((macros + count * u_macros))
    macro_bits=$((macro_bits + count * u_macro_bits))
    flop_ram=$((flop_ram + count * u_flop_ram))
    printf 'unit    %-12s x%d  %9d cells  %11.1f um2\n' "$name" "$count" "$u_cells" "$u_area"
  done
else
  echo "$cells $area $flops $macros $macro_bits $flop_ram" > "$out/figures.txt"
fi
printf 'cells   %d\n' "$cells"
printf 'area    %.1f um2\n' "$area"
printf 'flops   %d\n' "$flops"
printf 'ram     %d macro bits in %d macros, %d bits in flop arrays\n' \
  "$macro_bits" "$macros" "$flop_ram"

# Cells and area per module, submodules included
if grep -q '=== design hierarchy ===' "$out/stat.txt"; then
  awk '/=== design hierarchy ===/ {on = 1; next}
       on && /^ +[0-9]+ +[0-9.E+-]+ +[^ ]+$/ && $3 != "cells" {
         printf "module  %10d %12s  %s\n", $1, $2, $3; seen = 1; next}
       on && seen {exit}' "$out/stat.txt"
fi

# -----------------------------------------------------------------------------
# Slack
# -----------------------------------------------------------------------------
# The clock group holds the paths between registers and macros, the other
# groups the paths through ports.
slack_of() {
  grep -m1 -E 'slack \((VIOLATED|MET)\)' "$1" | awk '{print $1}'
}
reg=$(slack_of "$out/setup_reg2reg.txt" || true)
all=$(awk '/worst_setup_slack/ {print $2}' "$out/timing.txt")
test -n "$all" && test -n "$(slack_of "$out/setup_paths.txt" || true)" ||
  { echo "summary.sh: no setup path reported in $out" >&2; exit 1; }
printf 'setup   register to register %s ps, any path %s ps\n' "${reg:-none}" "$all"
printf 'hold    any path %s ps\n' "$(slack_of "$out/hold_paths.txt")"
printf 'failing %d setup endpoints\n' "$(grep -c VIOLATED "$out/setup_failing_endpoints.txt" || true)"
awk '/Path Group:/ {group = $3} /slack \(/ {if (!(group in worst)) worst[group] = $1}
     END {for (g in worst) printf "group   %-8s %s ps\n", g, worst[g]}' "$out/setup_paths.txt"

# Worst setup paths by register
echo "worst   register to register paths (slack, start, end)"
python3 "$(dirname "$0")/paths.py" "$out" setup_reg2reg.txt 10
