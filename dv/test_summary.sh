#!/usr/bin/env bash
# ============================================================================
# test_summary.sh : add up the result lines of every test suite
# ============================================================================
# Usage: test_summary.sh LOG_DIR SUITE...
# Each suite log must end its run with "N passed, M failed". A suite whose
# log has no such line counts as one failure.
set -u
dir=$1
shift
passed=0
failed=0
for suite in "$@"; do
  line=$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' "$dir/$suite.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$suite: no result line ($(cat "$dir/$suite.seconds" 2>/dev/null || echo "? s"))"
    failed=$((failed + 1))
    continue
  fi
  p=$(sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<< "$line")
  f=$(sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<< "$line")
  seconds=$(cat "$dir/$suite.seconds" 2>/dev/null || echo "? s")
  echo "$suite: $p passed, $f failed ($seconds)"
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
