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

# Synthesize
echo "synth: synthesizing $top with $(gatesyn --version)"
if ! gatesyn --top "$top" "${lib_args[@]}" "${dont_use_args[@]}" \
  --sdc "$sdc" --same-polarity --threads "$threads" \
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
{
  echo "top          $top"
  echo "area         $area um^2"
  echo "worst slack  $slack ps (setup, slow corner)"
  grep -h 'FLOW-04[0-2]' "$out/synth.log" || true
} > "$out/summary.rpt"
cat "$out/summary.rpt"

if awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
  fail "negative setup slack, see $out/timing.rpt"
fi
echo "synth: done"
