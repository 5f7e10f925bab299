#!/usr/bin/env bash
# ============================================================================
# run_programs.sh : run every test program on the model, QEMU and the cluster
# ============================================================================
# Usage: run_programs.sh BUILD_DIR NK_ISS CLUSTER_SIM PROGRAM...
# CLUSTER_SIM is empty when the cluster is not built. The program lists of
# the extra cluster runs come from the environment (NK_RESET_PROGRAMS,
# NK_AXI_RESET_PROGRAMS, NK_AXI_STRESS_PROGRAMS). NK_KINDS, when set, keeps
# only the checks of those kinds (cluster for a planted fault's run). NK_LOGS
# and NK_LABEL name the log folder and the result line of a second run
# beside the first. NK_CLUSTER_ELSEWHERE lists programs whose cluster check
# another suite makes, and the run names them instead.
set -u
build=$1
iss=$2
sim=$3
shift 3
cases=dv/tests/cases
logs=${NK_LOGS:-$build/log}
label=${NK_LABEL:-test-top}
jobs=${NK_JOBS:-$(nproc)}
max_cycles=${NK_MAX_CYCLES:-150000}
kinds=${NK_KINDS:-axistress axireset reset cluster iss order cosim qemu}
seeds=${NK_SEEDS:-}
for seed in $seeds; do
  [[ $seed =~ ^[0-9]+$ ]] || { echo "run_programs.sh: seed '$seed' of NK_SEEDS is not a number"; exit 1; }
done
mkdir -p "$logs"
rm -f "$logs"/*.result

# ---------------------------------------------------------------- lists
for list in known_issues.txt qemu_excluded.txt cycle_limits.txt cluster_plusargs.txt; do
  [ -f "$cases/$list" ] || { echo "run_programs.sh: $cases/$list is missing"; exit 1; }
done
if awk '!/^#/ && NF && !(NF == 2 && $2 ~ /^[0-9]+$/ && $2 > 0)' "$cases/cycle_limits.txt" | grep -q .; then
  echo "run_programs.sh: unparsed line in $cases/cycle_limits.txt"
  exit 1
fi

if awk '!/^#/ && NF { for (i = 2; i <= NF; i++) if ($i !~ /^\+[a-z_]+=[0-9]+$/) bad = 1; if (NF < 2) bad = 1 }
        END { exit !bad }' "$cases/cluster_plusargs.txt"; then
  echo "run_programs.sh: unparsed line in $cases/cluster_plusargs.txt"
  exit 1
fi

# Testbench plusargs of one program's cluster check, from cluster_plusargs.txt.
cluster_plusargs() {
  awk -v name="$1" '!/^#/ && $1 == name { $1 = ""; print }' "$cases/cluster_plusargs.txt"
}

# Watchdog of one program: its line in cycle_limits.txt or the default.
cycle_limit() {
  local cycles
  cycles=$(awk -v name="$1" '!/^#/ && $1 == name {print $2}' "$cases/cycle_limits.txt")
  echo "${cycles:-$max_cycles}"
}

# ---------------------------------------------------------------- one check
run_check() {
  local kind=$1 prog=$2
  local elf=$build/sw/$prog.elf
  local status=0 start=$SECONDS
  case $kind in
    iss)
      timeout 1200 "$iss" --log "$logs/$prog.model.log" "$elf" > "$logs/$prog.iss.out" 2>&1 || status=1
      ;;
    order|cosim|order.*|cosim.*)
      local seed=${kind#*.} mode=${kind%%.*}
      [ "$seed" = "$kind" ] && seed=$(printf '%s' "$prog" | cksum | awk '{print $1}')
      timeout 1200 "$iss" --"${mode/order/ordered}" "$seed" "$elf" > "$logs/$prog.$kind.out" 2>&1 ||
        status=1
      ;;
    qemu)
      local entry items=cpu,nochain
      entry=$(riscv64-unknown-elf-readelf -h "$elf" | awk '/Entry point/ {print $4}')
      timeout 1200 "$iss" --log "$logs/$prog.qemu-model.log" --log-vector "$elf" > /dev/null 2>&1
      # vector registers are logged only where main changes vector state
      grep -q '^core  *[0-9]*: + ' "$logs/$prog.qemu-model.log" && items=$items,vpu
      timeout 1200 qemu-system-riscv64 -M spike -m 256M -nographic -bios none \
        -monitor none -serial none -accel tcg,one-insn-per-tb=on \
        -cpu rv64,v=false,zve64x=true,vlen=512,elen=64,f=false,d=false,zfa=false,c=false,zca=false,s=false,h=false \
        -kernel "$elf" -d $items -D "$logs/$prog.qemu.log" > /dev/null 2>&1
      local qemu_rc=$?
      if [ $qemu_rc -ne 0 ]; then
        echo "qemu exit status $qemu_rc" > "$logs/$prog.qemu.out"
        status=1
      else
        python3 dv/tb/qemu_compare.py "$logs/$prog.qemu-model.log" "$logs/$prog.qemu.log" "$entry" \
          > "$logs/$prog.qemu.out" 2>&1 || status=1
      fi
      ;;
    cluster|reset|axireset|axistress)
      local seed extra="" cycles
      seed=$(printf '%s' "$prog" | cksum | awk '{print $1 % 1000000}')
      cycles=$(cycle_limit "$prog")
      case $kind in
        cluster) extra=$(cluster_plusargs "$prog") ;;
        reset) extra="+reset_at=4000" ;;
        axireset) extra="+reset_at=2000 +reset_axi=2" ;;
        axistress)
          # every DRAM access takes several times longer, so the watchdog is
          # three times the normal one
          extra="+axi_ready_percent=25 +axi_min_latency=20 +axi_max_latency=250"
          extra="$extra +axi_gap_percent=40 +axi_stall_permille=3 +axi_stall_cycles=200"
          cycles=$((3 * cycles))
          ;;
      esac
      # The cycle watchdog ends a run that hangs; the wall-clock limit only
      # guards against a simulator that stops making progress. A coverage
      # build writes its counts beside the output, and only when it passes.
      rm -f "$logs/$prog.$kind.dat"
      timeout 10800 "$sim" +elf="$elf" +seed_name="$prog" +max_cycles="$cycles" $extra \
        +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+coverage+file+"$logs/$prog.$kind.dat" \
        > "$logs/$prog.$kind.out" 2>&1 || status=1
      ;;
  esac
  echo "$kind $prog $status $((SECONDS - start))" > "$logs/$kind.$prog.result"
  # a planted fault's run stops starting checks after its first failure
  if [ -n "${NK_FIRST_FAIL:-}" ] && [ "$status" -ne 0 ]; then
    exit 255
  fi
}
export -f run_check cycle_limit cluster_plusargs
export build iss sim logs max_cycles cases

# ---------------------------------------------------------------- check list
listed() {
  case " $1 " in
    *" $2 "*) return 0 ;;
  esac
  return 1
}

checks=()
elsewhere=()
for prog in "$@"; do
  checks+=("iss $prog")
  if [ -n "$seeds" ]; then
    for seed in $seeds; do
      checks+=("order.$seed $prog" "cosim.$seed $prog")
    done
  else
    checks+=("order $prog" "cosim $prog")
  fi
  if ! awk '!/^#/ {print $1}' "$cases/qemu_excluded.txt" | grep -qx "$prog"; then
    checks+=("qemu $prog")
  fi
  if [ -n "$sim" ] && listed "${NK_CLUSTER_ELSEWHERE:-}" "$prog"; then
    elsewhere+=("$prog")
  elif [ -n "$sim" ]; then
    checks+=("cluster $prog")
    listed "${NK_RESET_PROGRAMS:-}" "$prog" && checks+=("reset $prog")
    listed "${NK_AXI_RESET_PROGRAMS:-}" "$prog" && checks+=("axireset $prog")
    listed "${NK_AXI_STRESS_PROGRAMS:-}" "$prog" && checks+=("axistress $prog")
  fi
done

# Cluster runs go first, longest watchdog first, so that the longest runs
# do not start last. Among equal watchdogs the AXI and reset runs lead.
: > "$logs/checks.list"
for kind in axistress axireset reset cluster; do
  listed "$kinds" "$kind" || continue
  printf '%s\n' "${checks[@]}" | grep "^$kind " | while read -r kind prog; do
    weight=$(cycle_limit "$prog")
    [ "$kind" = axistress ] && weight=$((3 * weight))
    echo "$weight $kind $prog"
  done
done | sort -s -k1,1nr | cut -d' ' -f2- >> "$logs/checks.list"
for kind in iss order cosim qemu; do
  listed "$kinds" "$kind" || continue
  printf '%s\n' "${checks[@]}" | grep -E "^$kind(\.[0-9]+)? " >> "$logs/checks.list"
done
xargs -P "$jobs" -L 1 bash -c 'run_check "$0" "$1"' < "$logs/checks.list"

# ---------------------------------------------------------------- summary
passed=0
failed=0
known=0
while read -r kind prog; do
  if [ ! -f "$logs/$kind.$prog.result" ] && [ -n "${NK_FIRST_FAIL:-}" ]; then
    echo "NOT RUN $kind $prog (an earlier check failed)"
    failed=$((failed + 1))
    continue
  elif [ ! -f "$logs/$kind.$prog.result" ]; then
    echo "FAIL $kind $prog (no result)"
    failed=$((failed + 1))
    continue
  fi
  read -r _ _ status _ < "$logs/$kind.$prog.result"
  if [ "$status" -eq 0 ]; then
    if awk '!/^#/ {print $1}' "$cases/known_issues.txt" | grep -qx "$kind:$prog"; then
      echo "PASS $kind $prog (listed in dv/tests/cases/known_issues.txt)"
    else
      echo "PASS $kind $prog"
    fi
    passed=$((passed + 1))
  elif awk '!/^#/ {print $1}' "$cases/known_issues.txt" | grep -qx "$kind:$prog"; then
    echo "KNOWN $kind $prog (dv/tests/cases/known_issues.txt)"
    known=$((known + 1))
  else
    echo "FAIL $kind $prog (see $logs/$prog.$kind.out)"
    failed=$((failed + 1))
  fi
done < "$logs/checks.list"
if [ -z "$sim" ] && listed "$kinds" cluster; then
  echo "cluster runs: not run, the cluster is not built"
fi
if [ -n "${NK_KINDS:-}" ]; then
  echo "checks run: $kinds only"
fi
if [ ${#elsewhere[@]} -gt 0 ]; then
  echo "cluster checks made by another suite (${#elsewhere[@]}): ${elsewhere[*]}"
fi
if [ -n "$seeds" ]; then
  echo "order and cosim seeds: $seeds"
fi
if [ $((passed + failed + known)) -eq 0 ]; then
  echo "FAIL no check was run"
  failed=1
fi
echo "known issues failing: $known"
echo "$label: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
