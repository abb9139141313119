#!/usr/bin/env bash
# Usage: equiv.sh WORK TOP FILE_LIST NETLIST STAGES [BOX...]
# Proves NETLIST equal to the RTL of TOP and writes the outcome to WORK/result
# as "proved", "not proved" or "not run", then the reason. Each BOX module is
# a black box in the reference as well. A box with parameters is renamed by
# their values (jsd_qrd_step__P1 for P = 1), and the netlist must name its
# instances' modules the same way.
set -uo pipefail

work=$1
top=$2
file_list=$3
netlist=$4
stages=$5
boxes=("${@:6}")

cell_libs=${EQUIV_CELL_LIBS:?}
macro_libs=${EQUIV_MACRO_LIBS:?}
threads=${EQUIV_THREADS:-2}
wall_s=${EQUIV_WALL_S:-3600}

outcome() {
  echo "$1" > "$work/result"
  echo "$top: $1"
  [[ $1 == proved* ]]
  exit $?
}

rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

[[ -s $netlist ]] || outcome "not run: no netlist at $netlist"

# REFERENCE
# The macros stay boxes in the reference and cells in the netlist, and both
# are read through their Liberty views, so they are compared at their pins.
lib_args=()
box_args=()
for lib in $cell_libs $macro_libs; do
  lib_args+=(--lib "$lib")
done
for lib in $macro_libs; do
  box_args+=(--blackbox "$(basename "$lib" .lib)")
done
for box in "${boxes[@]}"; do
  box_args+=(--blackbox "$box")
done
(( ${#boxes[@]} )) && box_args+=(--boxes-by-parameters)

gatesyn ref --top "$top" "${lib_args[@]}" "${box_args[@]}" --threads "$threads" \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" -f "$file_list" \
  > "$work/ref.log" 2>&1 || outcome "not run: the reference was not written, log in $work/ref.log"
if grep -q '^stop' "$work/in/findings.txt"; then
  outcome "not run: the reference was refused, see $work/in/findings.txt"
fi

# BOXES
# The reference names a box with parameters by a hash of them, which the
# boxes file explains in comments such as
# "// jsd_qrd_step__a3f2..: jsd_qrd_step #(.P(32'sh00000001))".
if (( ${#boxes[@]} )); then
  renames=$(python3 - "$work/in/ref.v.boxes" <<'PY'
import re, sys
for line in open(sys.argv[1]):
    match = re.match(r"// (\S+): (\S+) #\((.*)\)$", line.strip())
    if match:
        values = re.findall(r"\.(\w+)\(\d*'s?h([0-9a-fA-F]+)\)", match.group(3))
        if not values:
            sys.exit(f"parameters not read: {line.strip()}")
        suffix = "_".join(f"{name}{int(value, 16)}" for name, value in values)
        print(f"s/\\b{match.group(1)}\\b/{match.group(2)}__{suffix}/g")
PY
  ) || outcome "not run: the box names of the reference were not read"
  if [[ -n $renames ]]; then
    sed -i "$renames" "$work/in/ref.v" "$work/in/ref.v.boxes"
  fi

  # Every box that the netlist instantiates must be one that the reference
  # declares, or the check would compare against an empty module.
  for module in "${boxes[@]}"; do
    for name in $(awk -v box="$module" 'index($1, box) == 1 && $2 != "" && /^  / { print $1 }' "$netlist" | sort -u); do
      grep -q "^module $name(" "$work/in/ref.v.boxes" \
        || outcome "not run: the reference has no box $name"
    done
  done
fi

# An x in the RTL (a default branch that assigns x) is a free choice of the
# synthesis, so such a design is compared with x as don't-care.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

# NETLIST
# The checker refuses links and inputs in its own folder, so the netlist and
# the synthesis stages are copied one folder below.
cp "$netlist" "$work/in/net.v"
hints=""
if [[ -f $stages/hints.lec ]]; then
  cp -r "$stages" "$work/in/stages"
  hints="hints: ['in/stages']"
fi

# JOB
quoted_libs=$(printf "'%s', " $cell_libs $macro_libs)
cat > "$work/job.yaml" <<EOT
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
$hints
threads: $threads
budget_wall_s: $wall_s
report_json: 'report.json'
log_file: 'eqcheck.log'
EOT

# CHECK
# Only exit 0 is a proof. A real difference can also end as 2 (no answer).
status=0
(cd "$work" && timeout $((wall_s + 300)) eqcheck --config job.yaml > run.log 2>&1) || status=$?
verdict=$(grep -o 'Verdict: .*' "$work/run.log" | tail -n 1)
proved=proved
(( ${#boxes[@]} )) && proved="proved with ${boxes[*]} as boxes"
[[ $golden_x == dont_care ]] && proved+=", x of the RTL as don't-care"
case $status in
  0) outcome "$proved" ;;
  1) outcome "not proved: not equivalent, log in $work/run.log" ;;
  124) outcome "not proved: stopped after $((wall_s + 300)) s" ;;
  *) outcome "not proved: exit $status, ${verdict:-no verdict}, log in $work/run.log" ;;
esac
