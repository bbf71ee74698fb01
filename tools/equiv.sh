#!/bin/sh
# Equivalence of a routed netlist with the reference written at synthesis.
# Usage: equiv.sh FOLDER TOP NETLIST "CLOCKS" "LIBS" THREADS BUDGET_S
# FOLDER holds in/ref.v and in/stages from synthesis; the job runs there.
set -eu
folder=$1
top=$2
netlist=$3
clocks=$4
libs=$5
threads=$6
budget=$7

cd "$folder"
rm -rf in/lib in/net.v job.yaml report.json equiv.log equiv_free.log result
mkdir -p in/lib
cp "$netlist" in/net.v

# Libraries unpacked, the checker reads plain Liberty
lib_list=""
for lib in $libs; do
  name=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" > "in/lib/$name" ;;
    *) cp "$lib" "in/lib/$name" ;;
  esac
  lib_list="$lib_list${lib_list:+, }'in/lib/$name'"
done

boxes=""
if [ -f in/ref.v.boxes ]; then
  boxes=", 'in/ref.v.boxes'"
fi
clock_list=""
count=0
for clock in $clocks; do
  clock_list="$clock_list${clock_list:+, }'$clock'"
  count=$((count + 1))
done

write_job() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v'$boxes]"
    echo "  - ['in/net.v'$boxes]"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$lib_list]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: [$clock_list]"
    if [ "$count" -gt 1 ]; then
      echo "control_rule: off"
    fi
    echo "hints: ['in/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: report.json"
  } > job.yaml
}

# First the netlist must agree whatever value an x of the RTL holds. Where
# that finds a difference and the reference's findings name an x, an undriven
# net or an unlisted case arm, we check once more with such an x taken as any
# value that serves, and the result line says so.
golden_x=free
write_job
status=0
eqcheck --config job.yaml > equiv.log 2>&1 || status=$?
if [ "$status" -eq 1 ] && [ -s in/ref.v.findings ] \
  && grep -Eq '^(x|undriven|full_case|parallel_case) ' in/ref.v.findings; then
  mv equiv.log equiv_free.log
  golden_x=dont_care
  write_job
  status=0
  eqcheck --config job.yaml > equiv.log 2>&1 || status=$?
fi
tail -n 5 equiv.log
case $status in
  0) echo "equivalence: $top proved equal (golden_x $golden_x)" ;;
  1) echo "equivalence: $top differs" ;;
  2) echo "equivalence: $top undecided" ;;
  *) echo "equivalence: $top not checked (exit $status)" ;;
esac
echo "$status" > result
exit "$status"
