#!/usr/bin/env bash
# Layout and sign-off of each unit

set -u

root=$(pwd)
work=$(realpath -m "${BUILD_DIR:-build}/pnr")
units=${PNR_UNITS:?no units named}
steps=${PNR_STEPS:-synth layout signoff equiv}
defines=${PNR_DEFINES:-}
mkdir -p "$work"

has_step() {
  [[ " $steps " == *" $1 "* ]]
}

# Count the port bits of a netlist
port_bits() {
  awk '/^ *(input|output|inout) / {
         if (split($0, parts, "[\\[\\]:]") >= 3) {
           bits += parts[2] - parts[3] + 1
         } else {
           bits += 1
         }
       }
       END { print bits + 0 }' "$1"
}

# Run the open flow on one unit, with any further words as targets and variables
flow() {
  local unit=$1
  shift
  local synth=$work/$unit/synth
  $PNR_FLOW_CMD DESIGN_CONFIG="$root/pnr/config.mk" PNR_HOME="$root/pnr" \
    WORK_HOME="$work/$unit/flow" DESIGN_NAME="$unit" PNR_NETLIST="$synth/$unit.v" \
    PNR_AREA="$(awk '/^area /{print $2}' "$synth/summary.txt")" \
    PNR_PINS="$(port_bits "$synth/$unit.v")" \
    PNR_MACROS="$(awk '/^macros /{print $2}' "$synth/summary.txt")" "$@"
}

failed=0
summary=$work/summary.txt
printf "%-14s %8s %7s %9s %6s %10s %10s %10s %10s %7s\n" unit cells macros unrouted drc \
  setup_wc hold_wc setup_bc hold_bc equiv >"$summary"

for unit in $units; do
  dir=$work/$unit
  results=$dir/flow/results/asap7/$unit/base
  mkdir -p "$dir"
  start=$(date +%s)

  # Synthesize the unit alone
  if has_step synth; then
    echo "pnr: $unit: synthesis"
    rm -rf "$dir/synth"
    mkdir -p "$dir/synth"
    if ! $PNR_SYNTH_CMD -top "$unit" -out "$dir/synth" -stages "$dir/synth/stages" \
        >"$dir/synth/log" 2>&1; then
      tail -20 "$dir/synth/log"
      echo "FAIL pnr-$unit: synthesis"
      failed=1
      continue
    fi
  fi
  cells=$(awk '/^cells /{print $2}' "$dir/synth/summary.txt" 2>/dev/null)
  macros=$(awk '/^macros /{print $2}' "$dir/synth/summary.txt" 2>/dev/null)
  echo "pnr: $unit: ${cells:-?} cells, ${macros:-?} macros, $(port_bits "$dir/synth/$unit.v") port bits"

  # Place and route to the final layout
  if has_step layout; then
    echo "pnr: $unit: layout"
    rm -rf "$dir/flow"
    if ! flow "$unit" finish >"$dir/flow.log" 2>&1; then
      tail -30 "$dir/flow.log"
      echo "pnr: $unit: the flow stopped after $(( $(date +%s) - start )) s"
    fi
  fi

  # Count routed nets and DRC, and time both corners
  if has_step signoff; then
    echo "pnr: $unit: sign-off figures"
    rm -f "$dir/signoff.txt"
    routed=""
    for stage in 6_final 6_1_fill 5_route; do
      [ -f "$results/$stage.odb" ] && routed=$stage && break
    done
    if [ -n "$routed" ]; then
      PNR_SIGNOFF="$dir/signoff.txt" PNR_PATHS="$dir/paths.txt" \
        flow "$unit" RUN_SCRIPT="$root/pnr/signoff.tcl" run >"$dir/signoff.log" 2>&1
    fi
  fi
  figure() {
    awk -v key="$1" '$1 == key {print $2}' "$dir/signoff.txt" 2>/dev/null
  }
  unrouted=$(figure unrouted_nets)
  drc=$(figure drc_violations)
  setup_wc=$(figure setup_WC)
  hold_wc=$(figure hold_WC)
  setup_bc=$(figure setup_BC)
  hold_bc=$(figure hold_BC)

  # Prove the routed netlist equal to the RTL
  equiv=none
  if has_step equiv; then
    echo "pnr: $unit: equivalence"
    if [ -f "$results/6_final.v" ]; then
      # shellcheck disable=SC2086
      EQUIV_STAGES="$dir/synth/stages" $PNR_EQUIV_CMD "$unit" "$results/6_final.v" \
        "$dir/equiv" $defines
    else
      rm -rf "$dir/equiv"
      equiv=no_netlist
    fi
  fi

  # Read the verdict of this run or of the last one
  if [ -f "$dir/equiv/status" ]; then
    case $(cat "$dir/equiv/status") in
      0) equiv=pass ;;
      1) equiv=differ ;;
      2) equiv=open ;;
      *) equiv=error ;;
    esac
  fi

  # Judge the unit
  verdict=PASS
  reasons=""
  [ "${unrouted:-x}" = 0 ] || reasons+=" unrouted=${unrouted:-?}"
  [ "${drc:-x}" = 0 ] || reasons+=" drc=${drc:-?}"
  for pair in "setup_wc:$setup_wc" "hold_wc:$hold_wc" "setup_bc:$setup_bc" "hold_bc:$hold_bc"; do
    value=${pair#*:}
    if [ -z "$value" ] || awk -v v="$value" 'BEGIN {exit !(v < 0)}'; then
      reasons+=" ${pair%%:*}=${value:-?}"
    fi
  done
  [ "$equiv" = pass ] || reasons+=" equiv=$equiv"
  [ -n "$reasons" ] && verdict=FAIL

  printf "%-14s %8s %7s %9s %6s %10s %10s %10s %10s %7s\n" "$unit" "${cells:-?}" "${macros:-?}" \
    "${unrouted:-?}" "${drc:-?}" "${setup_wc:-?}" "${hold_wc:-?}" "${setup_bc:-?}" \
    "${hold_bc:-?}" "$equiv" >>"$summary"
  echo "$verdict pnr-$unit ($(( $(date +%s) - start )) s)${reasons}"
  [ "$verdict" = PASS ] || failed=1
done

echo "pnr: figures in ps, from $summary"
cat "$summary"
exit $failed
