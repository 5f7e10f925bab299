#!/usr/bin/env bash
# ============================================================================
# run_core.sh : run every core test program in its configurations
# ============================================================================
# Usage: run_core.sh BUILD_DIR
# Each run line is: program  link  configuration. A configuration is a named
# set of harness options with a fixed seed.
set -u
out=$1
sim=$out/obj/nk_core_tb
cover=${NK_COVER_DIR:-$out/cover}
mkdir -p "$cover"

declare -A config=(
  [calm]="+seed=11 +ready=100 +remote=4"
  [backpressure]="+seed=23 +ready=35 +remote=60 +inval"
  [hold]="+seed=37 +ready=60 +remote=30 +hold"
  [remote_fetch]="+seed=41 +ready=70 +remote=30"
  [other_tile]="+seed=53 +hart=1 +ready=80 +remote=20"
  [reset]="+seed=67 +ready=60 +remote=30 +reset_at=400"
)

runs=()
for test in t_alu t_branch t_muldiv t_mem t_trap t_csr t_irq t_fencei t_vec kernel; do
  runs+=("$test tile calm" "$test tile backpressure" "$test tile hold" "$test dram remote_fetch")
done
for test in t_amo t_pmp t_counter; do
  runs+=("$test tile calm" "$test tile backpressure" "$test tile hold")
done
for test in t_mem t_amo kernel; do
  runs+=("$test tile other_tile")
done
for test in t_alu t_branch t_mem t_amo t_irq; do
  runs+=("$test tile reset")
done
runs+=("t_perf tile calm")

passed=0
failed=0
for run in "${runs[@]}"; do
  read -r test link cfg <<< "$run"
  elf=$out/tests/$test.$link.elf
  tohost=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "tohost" {print $1}')
  start=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "_start" {print $1}')
  log=$out/logs/$test.$link.$cfg.log
  mkdir -p "$out/logs"
  if [ -z "$tohost" ] || [ -z "$start" ]; then
    failed=$((failed + 1))
    echo "FAIL $test.$link.$cfg (no tohost or _start symbol in $elf)"
    continue
  fi
  # a CPU-time limit, so that a loaded machine cannot end a run that is not hung
  (ulimit -t 600; exec "$sim" +hex="$out/tests/$test.$link.hex" +name="$test.$link.$cfg" \
    +tohost="$tohost" +boot="$start" +cycles=500000 ${config[$cfg]} \
    +verilator+coverage+file+"$cover/$test.$link.$cfg.dat") > "$log" 2>&1
  if grep -q "^$test.$link.$cfg: 1 passed, 0 failed" "$log"; then
    passed=$((passed + 1))
    echo "PASS $test.$link.$cfg $(grep -m1 'cycles,' "$log" | cut -d: -f2)"
  else
    failed=$((failed + 1))
    echo "FAIL $test.$link.$cfg (see $log)"
    # A planted-fault run needs only the first failure.
    [ -n "${NK_FIRST_FAIL:-}" ] && break
  fi
done
echo "core: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
