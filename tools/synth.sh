#!/bin/bash
# Synthesis and timing reports
set -euo pipefail
set -f

top=${SYNTH_TOP:?}
file_list=${SYNTH_FILELIST:?}
sdc=${SYNTH_SDC:?}
libs=${SYNTH_LIBS:?}
out=${SYNTH_OUT:?}
dont_use=${SYNTH_DONT_USE:-}
threads=${SYNTH_THREADS:-1}
params=${SYNTH_PARAMS:-}
stages=${SYNTH_STAGES:-}
check_slack=${SYNTH_CHECK_SLACK:-1}
goal=${SYNTH_GOAL:-balanced}

fail() {
  echo "synth: $*" >&2
  exit 1
}

# Check the inputs
command -v gatesyn > /dev/null || fail "gatesyn is not on PATH"
for file in $libs "$sdc" "$file_list"; do
  [ -f "$file" ] || fail "missing input $file"
done
mkdir -p "$out"

lib_args=()
for lib in $libs; do
  lib_args+=(--lib "$lib")
done
dont_use_args=()
for cell in $dont_use; do
  dont_use_args+=(--dont-use "$cell")
done
param_args=()
for param in $params; do
  param_args+=(-G "$param")
done
stage_args=()
if [ -n "$stages" ]; then
  rm -rf "$stages"
  stage_args+=(--stages "$stages")
fi

# Synthesize
echo "synth: synthesizing $top ${params:-at its defaults} for $goal with $(gatesyn --version)"
if ! gatesyn --top "$top" "${param_args[@]}" "${lib_args[@]}" "${dont_use_args[@]}" "${stage_args[@]}" \
  --sdc "$sdc" --same-polarity --goal "$goal" --threads "$threads" \
  --stat "$out/cells.rpt" -o "$out/$top.v" -F "$file_list" > "$out/synth.log" 2>&1; then
  tail -n 30 "$out/synth.log"
  fail "synthesis failed, see $out/synth.log"
fi

# Refuse constraints that did not apply
if grep -q '\[SDC-' "$out/synth.log"; then
  grep '\[SDC-' "$out/synth.log"
  fail "constraints in $sdc did not apply"
fi

# Time the netlist
echo "synth: timing the netlist"
if ! gatesyn tools/synth_report.tcl "$out/$top.v" "$top" "$sdc" "$out" $libs > "$out/report.log" 2>&1; then
  tail -n 30 "$out/report.log"
  fail "timing reports failed, see $out/report.log"
fi

# Summarize area and slack
area=$(awk '$1 == "area" { print $2 }' "$out/area.rpt")
slack=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$out/setup.rpt")
[ -n "$area" ] || fail "no area in $out/area.rpt"
[[ $slack =~ ^-?[0-9.]+$ ]] || fail "no worst slack in $out/setup.rpt"

# Take the worst setup slack of each clock from its worst path
clock_lines=()
clock_paths=$(grep -c '^Endpoint ' "$out/clocks.rpt" || true)
clock_names=($(awk '$1 == "clock" { print $2 }' "$out/clocks.rpt"))
[ "${#clock_names[@]}" -gt 0 ] || fail "no clocks in $out/clocks.rpt"
[ "$clock_paths" = "${#clock_names[@]}" ] || fail "not one path for each clock in $out/clocks.rpt"
index=0
while read -r clock_slack; do
  [[ $clock_slack =~ ^-?[0-9.]+$ ]] || fail "unparsed slack in $out/clocks.rpt"
  clock_lines+=("$(printf 'slack %-8s %s ps (setup, slow corner)' "${clock_names[$index]}" "$clock_slack")")
  index=$((index + 1))
done < <(sed -n 's/^Endpoint .*, slack \(-\?[0-9.]*\), from .*/\1/p' "$out/clocks.rpt")
[ "$index" = "${#clock_names[@]}" ] || fail "unparsed path in $out/clocks.rpt"
{
  echo "top          $top"
  echo "area         $area um^2"
  echo "worst slack  $slack ps (setup, slow corner)"
  printf '%s\n' "${clock_lines[@]}"
  grep -h 'FLOW-04[0-2]' "$out/synth.log" || true
} > "$out/summary.rpt"
cat "$out/summary.rpt"

if [ "$check_slack" = 1 ] && awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
  fail "negative setup slack, see $out/timing.rpt"
fi
echo "synth: done"
