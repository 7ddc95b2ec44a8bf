#!/usr/bin/env bash
# Routed netlist against RTL (eqcheck)
set -euo pipefail

if [ $# -ne 7 ]; then
  echo "usage: equivalence.sh TOP NETLIST STAGES WORK_DIR FILELIST DEFINES LIBS" >&2
  exit 2
fi

top=$1
netlist=$2
stages=$3
work_dir=$4
filelist=$5
defines=$6
libs=$7

# Lay out the folder: eqcheck refuses links and inputs in its own folder
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(realpath "$work_dir")
cp "$netlist" "$work_dir/in/netlist.v"
cp -r "$stages" "$work_dir/in/stages"

# Write the reference from the RTL
define_options=()
for define in $defines; do
  define_options+=(-D "$define")
done
lib_options=()
for lib in $libs; do
  lib_options+=(--lib "$lib")
done
echo "equivalence: $top reference from $filelist"
gatesyn ref --top "$top" "${define_options[@]}" "${lib_options[@]}" \
  -o "$work_dir/in/reference.v" --findings "$work_dir/in/findings.txt" \
  -f "$filelist" > "$work_dir/reference.log" 2>&1

# Show findings beyond the names in use; the job keeps golden_x free, which is the stricter choice
if grep -Evq '^(wire|memory|module|file|box) ' "$work_dir/in/findings.txt"; then
  echo "equivalence: $top reference findings:"
  grep -Ev '^(wire|memory|module|file|box) ' "$work_dir/in/findings.txt" | sed 's/^/  /'
fi

# Write the job
lib_list=$(printf "'%s', " $libs)
cat > "$work_dir/job.yaml" << EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 3600
threads: 2
report_json: 'report.json'
EOF

# Prove it; only exit 0 is a pass
echo "equivalence: $top proving $netlist"
status=0
(cd "$work_dir" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
grep -m1 'Verdict:' "$work_dir/eqcheck.log" | sed 's/.*Verdict: /equivalence: '"$top"' /' || true
if [ "$status" -ne 0 ]; then
  echo "equivalence: $top failed with exit $status, log in $work_dir/eqcheck.log"
  exit 1
fi
echo "equivalence: $top equivalent"
