#!/usr/bin/env bash
# Gate-level run of the synthesized top

set -u

root=$(pwd)
netlist=$(realpath "${GATE_NETLIST:?no netlist given}")
case_file=${GATE_CASE:-dv/tests/cases/add_then_remove.case}
out=$(realpath -m "${BUILD_DIR:-build}/gate")
limit=${GATE_TIMEOUT:-3600}
mkdir -p "$out"

# Run one directed case from unknown register values
echo "gate: $case_file on $netlist, registers and RAMs unknown at the start"
start=$SECONDS
# shellcheck disable=SC2086
(cd "$out" && timeout "$limit" $SIM $GATE_SIM_OPTS $SIM_TOP_OPT gob_gate_tb \
    -F "$root/dv/gate/files.f" -DGOB_SIZE_PNR "$netlist" \
    "$root/dv/tb/gob_regs_dpi.c" "$root/dv/tb/gob_assert_dpi.c" \
    "+case=$root/$case_file") >"$out/log" 2>&1
status=$?

# Report
grep -E '^(test |control |init |PASS|FAIL|ERROR)' "$out/log"
if [ $status -eq 0 ] && grep -q '^PASS' "$out/log"; then
  echo "PASS gate ($((SECONDS - start)) s)"
else
  tail -20 "$out/log"
  echo "FAIL gate: exit $status after $((SECONDS - start)) s, log in $out/log"
  exit 1
fi
