#!/usr/bin/env bash
# ============================================================================
# run_proofs.sh : run the SymbiYosys proofs and report each one
# ============================================================================
# Usage: run_proofs.sh OUT_DIR UNIT...
# With FORMAL_CI=1 only the proofs marked for CI in proofs.txt are run.
set -u
out=$1
shift
list=dv/formal/proofs.txt
limit=${FORMAL_TIMEOUT:-1800}
jobs=${FORMAL_JOBS:-3}
ci_only=${FORMAL_CI:-0}
export TMPDIR=${TMPDIR:-/tmp}

if ! command -v sby > /dev/null; then
  echo "formal: sby not found, no proof run"
  exit 1
fi
mkdir -p "$out"

# ---------------------------------------------------------------- selection
selected=()
costs=()
for unit in "$@"; do
  while read -r u file task kind ci cpu expect note; do
    [ "$u" = "$unit" ] || continue
    [ "$ci_only" = "1" ] && [ "$ci" != "yes" ] && continue
    if ! [[ "$cpu" =~ ^[0-9]+$ ]]; then
      echo "formal: no CPU time in the line of $file $task"
      exit 1
    fi
    selected+=("$file|$task|$kind|$expect|$note")
    costs+=("$cpu $file $task")
  done < <(grep -v '^#' "$list" | grep -v '^[[:space:]]*$')
done
if [ ${#selected[@]} -eq 0 ]; then
  echo "formal: no proof listed for: $*"
  exit 1
fi

name_of() {
  local base
  base=$(basename "$1" .sby)
  if [ "$2" = "-" ]; then echo "$base"; else echo "${base}_$2"; fi
}

# ---------------------------------------------------------------- runs
# Each process of a proof gets LIMIT seconds of CPU time, so that a loaded
# machine cannot leave a proof undecided. The wall-clock limit, three times
# as long, signals the whole process group, so the solvers stop with sby.
run_one() {
  local file=$1 task=$2 dir
  dir=$OUT/$(name_of "$file" "$task")
  rm -rf "$dir" "$dir.log" "$dir.rc"
  if [ "$task" = "-" ]; then
    (ulimit -t "$LIMIT"; exec timeout -k 30 $((3 * LIMIT)) sby -f -d "$dir" "$file") > "$dir.log" 2>&1
  else
    (ulimit -t "$LIMIT"; exec timeout -k 30 $((3 * LIMIT)) sby -f -d "$dir" "$file" "$task") > "$dir.log" 2>&1
  fi
  echo $? > "$dir.rc"
}
export -f run_one name_of
export OUT=$out LIMIT=$limit

# Longest first, so that the short proofs fill in at the end.
printf '%s\n' "${costs[@]}" | sort -k1,1nr -s | cut -d ' ' -f 2- |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

# ---------------------------------------------------------------- report
option() {
  awk -v key="$2" '/^\[/ {sec=$0; next} sec=="[options]" && $1==key {print $2; exit}' "$1" 2> /dev/null
}

proved=0
known=0
failed=0
undecided=0
for line in "${selected[@]}"; do
  IFS='|' read -r file task kind expect note <<< "$line"
  name=$(name_of "$file" "$task")
  dir=$out/$name
  rc=$(cat "$dir.rc" 2> /dev/null || echo none)
  status=$(awk '{print $1; exit}' "$dir/status" 2> /dev/null)
  mode=$(option "$dir/config.sby" mode)
  depth=$(option "$dir/config.sby" depth)
  engine=$(awk '/^\[/ {sec=$0; next} sec=="[engines]" && NF {print; exit}' "$dir/config.sby" 2> /dev/null)
  secs=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2> /dev/null | tail -n 1)
  cpu=$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2> /dev/null | tail -n 1)
  [ "$rc" = "124" ] || [ "$rc" = "137" ] && secs=$((3 * limit))
  steps=$(sed -n 's/.* step \([0-9]*\)$/\1/p' "$dir/logfile.txt" 2> /dev/null)
  step=$(head -n 1 <<< "$steps")
  last=$(sort -n <<< "$steps" | tail -n 1)

  case "$mode" in
    prove)
      if [[ "$engine" == smtbmc* ]]; then method="k-induction, depth ${depth:-20}"; else method="unbounded"; fi ;;
    bmc) method="bounded, depth $depth" ;;
    cover) method="cover, depth $depth" ;;
    *) method="mode unknown" ;;
  esac
  detail="$name ($engine, $method, ${secs:-?} s, ${cpu:-?} s CPU)"

  if [ "$rc" = "124" ] || [ "$rc" = "137" ]; then
    result=undecided
    why="no result within $((3 * limit)) s of wall-clock time"
  elif grep -qE 'returncode=-(9|24)\)' "$dir.log"; then
    result=undecided
    why="no result within $limit s of CPU time"
  elif [ "$status" = "UNKNOWN" ] || [ "$status" = "TIMEOUT" ]; then
    result=undecided
    why="the engine returned $status"
  elif [ "$kind" = "reach" ] && [ "$status" = "PASS" ]; then
    result=proved
    why="every cover reached, the last in step ${last:-?}"
  elif [ "$kind" = "reach" ] && [ "$status" = "FAIL" ]; then
    result=failed
    why="a cover was not reached within depth $depth, see $dir.log"
  elif [ "$status" = "PASS" ] && [ "$rc" = "0" ]; then
    result=proved
    why=""
  elif [ "$status" = "FAIL" ]; then
    result=failed
    why="counterexample in step ${step:-?}, trace in $dir/engine_0"
  else
    result=error
    why="did not finish (status ${status:-none}, exit $rc), see $dir.log"
  fi

  if [ "$expect" = "known" ] && [ "$result" = "failed" ]; then
    echo "KNOWN      $detail: $why. Known issue: $note"
    known=$((known + 1))
  elif [ "$expect" = "known" ] && [ "$result" = "proved" ]; then
    echo "FAILED     $detail: listed as a known failure but now holds${why:+ ($why)}, update the list"
    failed=$((failed + 1))
  elif [ "$result" = "proved" ]; then
    echo "PROVED     $detail${why:+: $why}"
    proved=$((proved + 1))
  elif [ "$result" = "undecided" ]; then
    echo "UNDECIDED  $detail: $why"
    undecided=$((undecided + 1))
  else
    echo "FAILED     $detail: $why"
    failed=$((failed + 1))
  fi
done
echo "formal: $proved passed, $((failed + undecided)) failed ($known known failures, $undecided undecided)"
[ "$failed" -eq 0 ] && [ "$undecided" -eq 0 ]
