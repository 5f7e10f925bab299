#!/usr/bin/env bash
# ============================================================================
# lhm_run.sh : monitor runs of the cluster testbench
# ============================================================================
# Usage: lhm_run.sh scenarios|equiv|equiv-all|fir BUILD_DIR CLUSTER_SIM REPO_HEX [PROGRAM...]
#   scenarios  the runs of dv/tests/cases/lhm/scenarios.txt
#   equiv      every PROGRAM with nk_lhm at its most aggressive setting
#   equiv-all  the same, for the release run's list of every program
#   fir        the FIR program with the monitor off and at its shortest
#              interval, and the MAC rate lost to the monitor
# NK_SCENARIOS, when set, keeps only the scenarios it names, and
# NK_SCENARIOS_ELSEWHERE names scenarios that another suite runs. NK_LOGS and
# NK_LABEL name the log folder and the result line of a run beside the
# others (the instrumented cluster of dv/cover).
set -u
mode=$1
build=$2
sim=$3
repo=$4
shift 4
cases=dv/tests/cases
known_list=$cases/known_issues.txt
logs=${NK_LOGS:-$build/lhm/$mode}
jobs=${NK_JOBS:-3}
max_cycles=${NK_MAX_CYCLES:-150000}
mkdir -p "$logs"
label=lhm-$mode
[ "$mode" = scenarios ] && label=lhm-top
label=${NK_LABEL:-$label}

if [ -z "$sim" ] || [ ! -x "$sim" ]; then
  echo "lhm_run: no cluster build (rtl/nk_cluster.f and make build-cluster)"
  echo "$label: 0 passed, 1 failed"
  exit 1
fi

# ---------------------------------------------------------------- one run
# The seed follows the program name, as in the monitor-off cluster check,
# so that both runs start from the same random state.
run_one() {
  local kind=$1 name=$2 elf=$3
  shift 3
  local seed status=0
  seed=$(basename "$elf" .elf | cksum | awk '{print $1 % 1000000}')
  rm -f "$logs/$name.$kind.dat"
  # a CPU-time limit, so that a loaded machine cannot end a run that is not hung
  (ulimit -t 3600; exec "$sim" +elf="$elf" +seed_name="$(basename "$elf" .elf)" +max_cycles="$max_cycles" \
    "$@" +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+coverage+file+"$logs/$name.$kind.dat") \
    > "$logs/$name.$kind.out" 2>&1 || status=1
  echo "$kind $name $status" > "$logs/$kind.$name.result"
}
export -f run_one
export sim logs max_cycles

listed() {
  awk '!/^#/ {print $1}' "$1" 2> /dev/null | grep -qxF "$2"
}

rm -f "$logs"/*.result
: > "$logs/runs.list"
case $mode in
  scenarios)
    while read -r name program args; do
      [[ -z "$name" || "$name" == \#* ]] && continue
      [ -n "${NK_SCENARIOS:-}" ] && [[ " $NK_SCENARIOS " != *" $name "* ]] && continue
      if [[ " ${NK_SCENARIOS_ELSEWHERE:-} " == *" $name "* ]]; then
        echo "lhm_run: scenario $name runs in another suite"
        continue
      fi
      echo "lhm $name $build/sw/$program.elf ${args//REPO/$repo}" >> "$logs/runs.list"
    done < "$cases/lhm/scenarios.txt"
    for name in ${NK_SCENARIOS:-}; do
      if ! grep -q "^lhm $name " "$logs/runs.list"; then
        echo "lhm_run: scenario $name is not in $cases/lhm/scenarios.txt"
        echo "$label: 0 passed, 1 failed"
        exit 1
      fi
    done
    ;;
  equiv|equiv-all)
    # Tests hold vector instructions back for up to a test length each, so
    # the watchdog is three times the normal one, as in the AXI stress runs.
    # A program whose cluster check is a known failure has no passing run
    # with the monitor off to agree with, so it is not run and is reported
    # as known.
    max_cycles=$((3 * max_cycles))
    for prog in "$@"; do
      if listed "$known_list" "cluster:$prog"; then
        echo "lhm-equiv $prog skip" > "$logs/lhm-equiv.$prog.result"
        continue
      fi
      extra=""
      listed "$cases/lhm/equiv_no_drain.txt" "$prog" && extra="+lhm_drain=0"
      echo "lhm-equiv $prog $build/sw/$prog.elf +lhm=aggressive +lhm_repo=$repo $extra"
    done >> "$logs/runs.list"
    ;;
  fir)
    echo "lhm-fir off $build/sw/fir.elf +trace" >> "$logs/runs.list"
    echo "lhm-fir shortest $build/sw/fir.elf +trace +lhm=shortest +lhm_repo=$repo" >> "$logs/runs.list"
    ;;
  *)
    echo "lhm_run: unknown mode $mode"
    exit 1
    ;;
esac
# xargs would join a line that ends in a blank to the next one
sed -i 's/[[:space:]]*$//' "$logs/runs.list"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$logs/runs.list"

# ---------------------------------------------------------------- FIR figure
# The loss is measured even when a run fails its model comparison, as long
# as both runs printed the figures; the status of each run is reported
# beside it.
if [ "$mode" = fir ]; then
  status=0
  for run in off shortest; do
    read -r _ _ code < "$logs/lhm-fir.$run.result"
    python3 dv/tests/fir_report.py cluster "$build/sw/fir.elf" "$logs/$run.lhm-fir.out" \
      > "$logs/fir_$run.report" 2>&1
    echo "lhm-fir: monitor $run: $(grep 'fir: cluster' "$logs/fir_$run.report" || echo 'no figure')" \
      "(run status $code)"
    [ "$code" -eq 0 ] || status=1
  done
  python3 dv/tests/lhm_fir_loss.py "$logs/fir_off.report" "$logs/fir_shortest.report" || status=1
  if [ $status -ne 0 ] && listed "$known_list" "lhm-fir:fir"; then
    echo "KNOWN lhm-fir fir (dv/tests/cases/known_issues.txt)"
    echo "lhm-fir: 0 passed, 0 failed"
    exit 0
  fi
  [ $status -eq 0 ] && echo "lhm-fir: 1 passed, 0 failed" || echo "lhm-fir: 0 passed, 1 failed"
  exit $status
fi

# ---------------------------------------------------------------- summary
passed=0
failed=0
known=0
for result in "$logs"/*.result; do
  read -r kind name status < "$result"
  if [ "$status" = skip ]; then
    echo "KNOWN $kind $name (not run: its cluster check fails with the monitor off, cluster:$name in dv/tests/cases/known_issues.txt)"
    known=$((known + 1))
  elif [ "$status" -eq 0 ]; then
    echo "PASS $kind $name"
    passed=$((passed + 1))
  elif listed "$known_list" "$kind:$name"; then
    echo "KNOWN $kind $name (dv/tests/cases/known_issues.txt)"
    known=$((known + 1))
  else
    echo "FAIL $kind $name (see $logs/$name.$kind.out)"
    failed=$((failed + 1))
  fi
done
echo "known issues failing: $known"
echo "$label: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
