#!/usr/bin/env bash
# ============================================================================
# run_programs.sh : run every test program on the model, QEMU and the cluster
# ============================================================================
# Usage: run_programs.sh BUILD_DIR NK_ISS CLUSTER_SIM PROGRAM...
# Every program runs on the model alone, on the model with late bank events
# (order), through the DPI comparison with a second model standing in for
# the design (cosim), on QEMU unless qemu_excluded.txt names it, and on the
# cluster.
# CLUSTER_SIM is empty while the cluster top level does not exist. The
# programs in NK_RESET_PROGRAMS also run once with a reset in mid-traffic.
set -u
build=$1
iss=$2
sim=$3
shift 3
cases=dv/tests/cases
logs=$build/log
mkdir -p "$logs"
rm -f "$logs"/*.result

# ---------------------------------------------------------------- one check
run_check() {
  local kind=$1 prog=$2
  local elf=$build/sw/$prog.elf
  local status=0
  case $kind in
    iss)
      timeout 120 "$iss" --log "$logs/$prog.model.log" "$elf" > "$logs/$prog.iss.out" 2>&1 || status=1
      ;;
    order|cosim)
      local seed
      seed=$(printf '%s' "$prog" | cksum | awk '{print $1}')
      timeout 120 "$iss" --"${kind/order/ordered}" "$seed" "$elf" > "$logs/$prog.$kind.out" 2>&1 ||
        status=1
      ;;
    qemu)
      local entry
      entry=$(riscv64-unknown-elf-readelf -h "$elf" | awk '/Entry point/ {print $4}')
      timeout 120 "$iss" --log "$logs/$prog.qemu-model.log" "$elf" > /dev/null 2>&1
      timeout 300 qemu-system-riscv64 -M spike -m 256M -nographic -bios none \
        -monitor none -serial none -accel tcg,one-insn-per-tb=on \
        -cpu rv64,v=false,zve64x=true,vlen=512,elen=64,f=false,d=false,zfa=false,c=false,zca=false,s=false,h=false \
        -kernel "$elf" -d cpu,nochain -D "$logs/$prog.qemu.log" > /dev/null 2>&1
      local qemu_rc=$?
      if [ $qemu_rc -ne 0 ]; then
        echo "qemu exit status $qemu_rc" > "$logs/$prog.qemu.out"
        status=1
      else
        python3 dv/tb/qemu_compare.py "$logs/$prog.qemu-model.log" "$logs/$prog.qemu.log" "$entry" \
          > "$logs/$prog.qemu.out" 2>&1 || status=1
      fi
      ;;
    cluster|reset)
      local seed extra=""
      seed=$(printf '%s' "$prog" | cksum | awk '{print $1 % 1000000}')
      [ "$kind" = reset ] && extra="+reset_at=4000"
      timeout 900 "$sim" +elf="$elf" +seed_name="$prog" $extra \
        +verilator+rand+reset+2 +verilator+seed+"$seed" > "$logs/$prog.$kind.out" 2>&1 || status=1
      ;;
  esac
  echo "$kind $prog $status" > "$logs/$kind.$prog.result"
}
export -f run_check
export build iss sim logs

# ---------------------------------------------------------------- check list
checks=()
for prog in "$@"; do
  checks+=("iss $prog" "order $prog" "cosim $prog")
  if ! awk '!/^#/ {print $1}' "$cases/qemu_excluded.txt" | grep -qx "$prog"; then
    checks+=("qemu $prog")
  fi
  if [ -n "$sim" ]; then
    checks+=("cluster $prog")
    case " ${NK_RESET_PROGRAMS:-} " in
      *" $prog "*) checks+=("reset $prog") ;;
    esac
  fi
done
printf '%s\n' "${checks[@]}" | xargs -P "$(nproc)" -L 1 bash -c 'run_check "$0" "$1"'

# ---------------------------------------------------------------- summary
passed=0
failed=0
known=0
for result in "$logs"/*.result; do
  read -r kind prog status < "$result"
  if [ "$status" -eq 0 ]; then
    echo "PASS $kind $prog"
    passed=$((passed + 1))
  elif awk '!/^#/ {print $1}' "$cases/known_issues.txt" | grep -qx "$kind:$prog"; then
    echo "KNOWN $kind $prog (dv/tests/cases/known_issues.txt)"
    known=$((known + 1))
  else
    echo "FAIL $kind $prog (see $logs/$prog.$kind.out)"
    failed=$((failed + 1))
  fi
done
if [ -z "$sim" ]; then
  echo "cluster runs: not run here, make test-cluster runs the programs on the RTL"
fi
echo "known issues failing: $known"
echo "test-top: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
