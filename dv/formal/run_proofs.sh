#!/usr/bin/env bash
# ============================================================================
# run_proofs.sh : run the SymbiYosys proofs and summarize them
# ============================================================================
# Usage: run_proofs.sh OUT_DIR UNIT...
# Runs every line of dv/formal/proofs.txt whose unit is named, three at a
# time, each under a one-hour limit, then prints one line per proof. A proof
# that fails, times out, ends without a status or does not run fails the
# target, and so does a known starvation trace that is no longer reached.
set -u
out=$1
shift
list=dv/formal/proofs.txt
limit=${FORMAL_TIMEOUT:-3600}
export TMPDIR=${TMPDIR:-/tmp}

if ! command -v sby > /dev/null; then
  echo "formal: sby not found"
  exit 1
fi
mkdir -p "$out"

# ---------------------------------------------------------------- selection
selected=()
for unit in "$@"; do
  while read -r u file task expect; do
    [ "$u" = "$unit" ] && selected+=("$file $task $expect")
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
run_one() {
  local file=$1 task=$2 dir
  dir=$OUT/$(name_of "$file" "$task")
  rm -rf "$dir"
  if [ "$task" = "-" ]; then
    timeout "$LIMIT" sby -f -d "$dir" "$file" > "$dir.log" 2>&1
  else
    timeout "$LIMIT" sby -f -d "$dir" "$file" "$task" > "$dir.log" 2>&1
  fi
  echo $? > "$dir.rc"
}
export -f run_one name_of
export OUT=$out LIMIT=$limit

printf '%s\n' "${selected[@]}" | xargs -P 3 -L 1 bash -c 'run_one "$0" "$1"'

# ---------------------------------------------------------------- summary
passed=0
failed=0
known=0
for line in "${selected[@]}"; do
  read -r file task expect <<< "$line"
  name=$(name_of "$file" "$task")
  dir=$out/$name
  rc=$(cat "$dir.rc" 2> /dev/null || echo none)
  status=$(awk '{print $1}' "$dir/status" 2> /dev/null)
  mode=$(awk '/^\[/ {sec=$0} sec=="[options]" && $1=="mode" {print $2}' "$dir/config.sby" 2> /dev/null)
  depth=$(awk '/^\[/ {sec=$0} sec=="[options]" && $1=="depth" {print $2}' "$dir/config.sby" 2> /dev/null)
  engine=$(awk '/^\[/ {sec=$0; next} sec=="[engines]" && NF {print; exit}' "$dir/config.sby" 2> /dev/null)
  secs=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2> /dev/null | tail -n 1)
  step=$(sed -n 's/.*Reached cover statement in step \([0-9]*\).*/\1/p' "$dir/logfile.txt" 2> /dev/null | head -n 1)

  case "$mode" in
    prove) reach="unbounded" ;;
    bmc) reach="bounded, depth $depth" ;;
    cover) reach="cover, depth $depth" ;;
    *) reach="mode unknown" ;;
  esac
  detail="$name: $engine, $reach, ${secs:-?} s"

  if [ "$rc" = "124" ]; then
    echo "FAIL  $detail, timed out after $limit s"
    failed=$((failed + 1))
  elif [ "$expect" = "known" ] && [ "$status" = "PASS" ]; then
    echo "KNOWN $detail, starvation trace reached in step ${step:-?} (known issue)"
    known=$((known + 1))
  elif [ "$expect" = "known" ]; then
    echo "FAIL  $detail, listed starvation trace not reached (status ${status:-none}), update the known issues"
    failed=$((failed + 1))
  elif [ "$status" = "PASS" ] && [ "$rc" = "0" ]; then
    echo "PASS  $detail"
    passed=$((passed + 1))
  else
    echo "FAIL  $detail, status ${status:-none}, see $dir.log"
    failed=$((failed + 1))
  fi
done
echo "known starvation traces: $known"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
