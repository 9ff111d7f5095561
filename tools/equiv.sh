#!/bin/bash
# Equivalence of a netlist with the RTL
set -euo pipefail
set -f

top=${EQUIV_TOP:?}
file_list=${EQUIV_FILELIST:?}
libs=${EQUIV_LIBS:?}
netlist=${EQUIV_NETLIST:?}
stages=${EQUIV_STAGES:?}
clocks=${EQUIV_CLOCKS:?}
work=${EQUIV_OUT:?}
params=${EQUIV_PARAMS:-}
threads=${EQUIV_THREADS:-1}
wall=${EQUIV_WALL_S:-3600}

fail() {
  echo "equiv: $*" >&2
  exit 1
}

# Check the inputs
command -v gatesyn > /dev/null || fail "gatesyn is not on PATH"
command -v eqcheck > /dev/null || fail "eqcheck is not on PATH"
for file in $libs "$file_list" "$netlist"; do
  [ -f "$file" ] || fail "missing input $file"
done
[ -d "$stages" ] || fail "missing stages folder $stages"

# Copy the inputs one folder below the working folder, which the checker requires
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_args=()
lib_list=""
for lib in $libs; do
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done
param_args=()
for param in $params; do
  param_args+=(-G "$param")
done
clock_list=""
for clock in $clocks; do
  clock_list+="${clock_list:+, }'$clock'"
done

# Write the reference
echo "equiv: writing the reference of $top ${params:-at its defaults}"
if ! gatesyn ref --top "$top" "${param_args[@]}" "${lib_args[@]}" --threads "$threads" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" -F "$file_list" > "$work/ref.log" 2>&1; then
  tail -n 30 "$work/ref.log"
  fail "reference failed, see $work/ref.log"
fi

# Let an unknown value of the reference take any value in the netlist, as the
# findings require, and list each one
golden_x=free
if grep -qE '^(z|stop)\b' "$work/in/findings.txt"; then
  grep -E '^(z|stop)\b' "$work/in/findings.txt"
  fail "the reference has three-state nets or stopped, see $work/in/findings.txt"
fi
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
  echo "equiv: unknown values in the reference, compared as don't-care:"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt" | sed 's/^/  /'
fi

# Several clocks need the control rule off, so glitches and crossings go unchecked
cat > "$work/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clock_list]
control_rule: off
hints: ['in/stages']
threads: $threads
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Prove, where only exit 0 passes
echo "equiv: proving $(basename "$netlist") with $(eqcheck --version 2>&1 | head -n 1)"
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -n 5 "$work/run.log"
case $status in
  0) echo "equiv: equivalent" ;;
  1) fail "not equivalent, see $work/run.log" ;;
  2) fail "no answer, see $work/run.log" ;;
  *) fail "eqcheck exited with $status, see $work/run.log" ;;
esac
