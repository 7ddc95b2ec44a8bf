#!/usr/bin/env bash
# Gate-level test in Poppy
set -euo pipefail

if [ $# -lt 6 ]; then
  echo "usage: gate_sim.sh NETLIST OUT TEST SEED CELL_DIR FILELIST..." >&2
  exit 2
fi
netlist=$1
out=$2
test_name=$3
seed=$4
cell_dir=$5
shift 5
filelists=("$@")

fail() {
  echo "gls: $*"
  exit 1
}

# Check every input before the run
[ -n "$out" ] || fail "no output folder given"
[ -f "$netlist" ] || fail "no netlist at $netlist (run make synth first)"
[ -d "$cell_dir" ] || fail "no cell models in $cell_dir"
shopt -s nullglob
cells=("$cell_dir"/asap7sc7p5t_*_RVT_*.v)
shopt -u nullglob
[ ${#cells[@]} -eq 5 ] || fail "expected 5 RVT cell model files in $cell_dir, found ${#cells[@]}"
[ -f "$cell_dir/empty.v" ] || fail "missing $cell_dir/empty.v"
cells+=("$cell_dir/empty.v")
for list in "${filelists[@]}"; do
  [ -f "$list" ] || fail "missing file list $list"
  while read -r entry; do
    entry=${entry%%//*}
    entry=${entry//[[:space:]]/}
    case "$entry" in
      "" | +incdir+*) ;;
      *) [ -f "$entry" ] || fail "missing $entry, named in $list" ;;
    esac
  done < "$list"
done

# Build the command: cells, macros, netlist, then the testbench
command=(poppy sim -nospecify --timescale 1ns/1ps --cache "$out/cache")
command+=("${cells[@]}")
command+=(-f "${filelists[0]}" "$out/netlist.v")
for list in "${filelists[@]:1}"; do
  command+=(-f "$list")
done
command+=(--top blm_tb_top --seed "$seed" "+test=$test_name")

rm -rf "$out"
mkdir -p "$out"

# Rename the netlist's top for the shell in the gate-level file list, which keeps the nets that
# the testbench reads inside the RTL
tops=$(grep -c '^module blm_lmon(' "$netlist" || true)
[ "$tops" -eq 1 ] || fail "expected one module blm_lmon in $netlist, found $tops"
sed 's/^module blm_lmon(/module blm_lmon_gates(/' "$netlist" > "$out/netlist.v"

log=$out/gls.log
echo "gls: $test_name, seed $seed, on $netlist"
echo "gls: log in $log"
echo "\$ ${command[*]}" > "$log"
status=0
"${command[@]}" >> "$log" 2>&1 || status=$?
echo "gls: the simulator exited with $status"

# Judge the log
failed=0
if [ $status -ne 0 ]; then
  failed=1
fi
errors=$(grep -c -E '^(ERROR|FATAL)|^poppy: error' "$log" || true)
if [ "$errors" -ne 0 ]; then
  echo "gls: $errors error lines, the first of them:"
  grep -E -n '^(ERROR|FATAL)|^poppy: error' "$log" | head -n 10 || true
  failed=1
fi
if ! grep -q -x 'TEST PASSED' "$log"; then
  echo "gls: no TEST PASSED line"
  failed=1
fi
summary=$(grep -E '^output check: [0-9]+ cycles checked after reset, [0-9]+ with an unknown' "$log" || true)
if [ -z "$summary" ]; then
  echo "gls: the output check printed no summary"
  failed=1
else
  echo "gls: $summary"
  read -r checked unknown < <(sed -E 's/^output check: ([0-9]+) cycles.*, ([0-9]+) with.*/\1 \2/' <<< "$summary")
  if [ "$checked" -eq 0 ] || [ "$unknown" -ne 0 ]; then
    failed=1
  fi
fi
if [ $failed -ne 0 ]; then
  echo "gls: failed"
  exit 1
fi
echo "gls: passed"
