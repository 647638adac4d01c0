#!/usr/bin/env bash
# Layout and sign-off of each unit

set -u

root=$(pwd)
work=$(realpath -m "${BUILD_DIR:-build}/pnr")
units=${PNR_UNITS:?no units named}
steps=${PNR_STEPS:-synth layout signoff equiv}
defines=${PNR_DEFINES:-}
jobs=${PNR_JOBS:-1}
timer=/usr/bin/time
mkdir -p "$work"

# Refuse a run that could not measure itself
if ! [[ $jobs =~ ^[1-9][0-9]*$ ]]; then
  echo "FAIL pnr: PNR_JOBS must be a positive count, not '$jobs'"
  exit 1
fi
if [ ! -x "$timer" ]; then
  echo "FAIL pnr: $timer is missing, so no step can be measured"
  exit 1
fi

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

# Run a command and keep its wall time and the peak memory of its largest process
timed() {
  local record=$1
  shift
  "$timer" -f "wall_s %e peak_kb %M" -o "$record" "$@"
}

# Run the open flow on one unit, with any further words as targets and variables
flow() {
  local unit=$1
  local record=$2
  shift 2
  local synth=$work/$unit/synth
  # shellcheck disable=SC2086
  timed "$record" $PNR_FLOW_CMD NUM_CORES="$unit_threads" DESIGN_CONFIG="$root/pnr/config.mk" PNR_HOME="$root/pnr" \
    WORK_HOME="$work/$unit/flow" DESIGN_NAME="$unit" PNR_NETLIST="$synth/$unit.v" \
    PNR_AREA="$(awk '/^area /{print $2}' "$synth/summary.txt")" \
    PNR_PINS="$(port_bits "$synth/$unit.v")" \
    PNR_MACROS="$(awk '/^macros /{print $2}' "$synth/summary.txt")" "$@"
}

# Read the figure that follows a key in a step record or in the sign-off figures
figure_of() {
  awk -v key="$2" '{ for (i = 1; i < NF; i++) if ($i == key) value = $(i + 1) }
                   END { print value }' "$1" 2>/dev/null
}

# Lay out one unit and leave its summary row and verdict in its folder
run_unit() {
  local unit=$1
  local dir=$work/$unit
  local results=$dir/flow/results/asap7/$unit/base
  local start
  start=$(date +%s)
  mkdir -p "$dir"

  # Take the unit's own thread count where one is set
  local own=PNR_THREADS_$unit
  unit_threads=${!own:-${PNR_THREADS:-2}}
  if ! [[ $unit_threads =~ ^[1-9][0-9]*$ ]]; then
    echo "FAIL pnr-$unit: $own must be a positive count, not '$unit_threads'" | tee "$dir/verdict.txt"
    return
  fi

  # Synthesize the unit alone
  if has_step synth; then
    echo "pnr: $unit: synthesis"
    rm -rf "$dir/synth"
    mkdir -p "$dir/synth"
    # shellcheck disable=SC2086
    if ! timed "$dir/time.synth" $PNR_SYNTH_CMD -top "$unit" -out "$dir/synth" \
        -stages "$dir/synth/stages" -threads "$unit_threads" >"$dir/synth/log" 2>&1; then
      tail -20 "$dir/synth/log" | sed "s/^/pnr: $unit: /"
      echo "pnr: $unit: synthesis failed"
    fi
  fi
  local cells macros
  cells=$(figure_of "$dir/synth/summary.txt" cells)
  macros=$(figure_of "$dir/synth/summary.txt" macros)
  if [ -f "$dir/synth/$unit.v" ] && [ -f "$dir/synth/summary.txt" ]; then
    echo "pnr: $unit: ${cells:-?} cells, ${macros:-?} macros, $(port_bits "$dir/synth/$unit.v") port bits"

    # Place and route to the final layout
    if has_step layout; then
      echo "pnr: $unit: layout"
      rm -rf "$dir/flow"
      if ! flow "$unit" "$dir/time.layout" finish >"$dir/flow.log" 2>&1; then
        tail -30 "$dir/flow.log" | sed "s/^/pnr: $unit: /"
        echo "pnr: $unit: the flow stopped after $(( $(date +%s) - start )) s"
      fi
    fi

    # Count routed nets and DRC, and time both corners
    if has_step signoff; then
      echo "pnr: $unit: sign-off figures"
      rm -f "$dir/signoff.txt" "$dir/paths.txt" "$dir/groups.txt"
      local routed=""
      local stage
      for stage in 6_final 6_1_fill 5_route; do
        [ -f "$results/$stage.odb" ] && routed=$stage && break
      done
      if [ -n "$routed" ]; then
        PNR_SIGNOFF="$dir/signoff.txt" PNR_PATHS="$dir/paths.txt" PNR_GROUPS="$dir/groups.txt" \
          flow "$unit" "$dir/time.signoff" RUN_SCRIPT="$root/pnr/signoff.tcl" run \
          >"$dir/signoff.log" 2>&1
      fi
    fi

    # Prove the routed netlist equal to the RTL
    if has_step equiv; then
      echo "pnr: $unit: equivalence"
      if [ -f "$results/6_final.v" ]; then
        # shellcheck disable=SC2086
        EQUIV_STAGES="$dir/synth/stages" EQUIV_THREADS=$unit_threads timed "$dir/time.equiv" $PNR_EQUIV_CMD "$unit" \
          "$results/6_final.v" "$dir/equiv" $defines 2>&1 | sed "s/^/pnr: $unit: /"
      else
        rm -rf "$dir/equiv"
      fi
    fi
  fi

  local unrouted drc setup_wc hold_wc setup_bc hold_bc
  unrouted=$(figure_of "$dir/signoff.txt" unrouted_nets)
  drc=$(figure_of "$dir/signoff.txt" drc_violations)
  setup_wc=$(figure_of "$dir/signoff.txt" setup_WC)
  hold_wc=$(figure_of "$dir/signoff.txt" hold_WC)
  setup_bc=$(figure_of "$dir/signoff.txt" setup_BC)
  hold_bc=$(figure_of "$dir/signoff.txt" hold_BC)

  # Read the verdict of this run or of the last one
  local equiv=none
  if has_step equiv && [ ! -f "$results/6_final.v" ]; then
    equiv=no_netlist
  elif [ -f "$dir/equiv/status" ]; then
    case $(cat "$dir/equiv/status") in
      0) equiv=pass ;;
      1) equiv=differ ;;
      2) equiv=open ;;
      *) equiv=error ;;
    esac
  fi

  # Take the unit's wall time and the peak of its largest process
  local wall peak record value
  wall=$(( $(date +%s) - start ))
  peak=0
  for record in "$dir"/time.*; do
    [ -f "$record" ] || continue
    value=$(figure_of "$record" peak_kb)
    [ -n "$value" ] && [ "$value" -gt "$peak" ] && peak=$value
  done
  peak=$(awk -v kb="$peak" 'BEGIN {printf "%.1f", kb / 1048576}')

  # Judge the unit
  local verdict=PASS
  local reasons=""
  local pair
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

  printf "%-14s %8s %7s %9s %6s %10s %10s %10s %10s %10s %7s %7s\n" "$unit" "${cells:-?}" \
    "${macros:-?}" "${unrouted:-?}" "${drc:-?}" "${setup_wc:-?}" "${hold_wc:-?}" \
    "${setup_bc:-?}" "${hold_bc:-?}" "$equiv" "$wall" "$peak" >"$dir/row.txt"
  echo "$verdict pnr-$unit ($wall s, ${peak} GB)${reasons}" | tee "$dir/verdict.txt"
}

# Clear the verdicts of earlier runs, so that a unit that dies leaves none
for unit in $units; do
  rm -f "$work/$unit/row.txt" "$work/$unit/verdict.txt" "$work/$unit"/time.*
done

# Run the units, up to PNR_JOBS at once, in the order given
echo "pnr: $(wc -w <<<"$units") units, $jobs at a time, ${PNR_THREADS:-2} threads each unless set"
begin=$(date +%s)
for unit in $units; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_unit "$unit" &
done
wait

# Write the summary once every unit has ended
failed=0
summary=$work/summary.txt
printf "%-14s %8s %7s %9s %6s %10s %10s %10s %10s %10s %7s %7s\n" unit cells macros unrouted drc \
  setup_wc hold_wc setup_bc hold_bc equiv wall_s peak_gb >"$summary"
for unit in $units; do
  if [ -f "$work/$unit/row.txt" ] && [ -f "$work/$unit/verdict.txt" ]; then
    cat "$work/$unit/row.txt" >>"$summary"
    grep -q '^PASS ' "$work/$unit/verdict.txt" || failed=1
  else
    printf "%-14s %s\n" "$unit" "no result" >>"$summary"
    echo "FAIL pnr-$unit: the unit ended without a verdict"
    failed=1
  fi
done

echo "pnr: figures in ps, times in s, memory in GB, from $summary"
cat "$summary"
echo "pnr: $(( $(date +%s) - begin )) s for all units"
for unit in $units; do
  cat "$work/$unit/verdict.txt" 2>/dev/null
done
exit $failed
