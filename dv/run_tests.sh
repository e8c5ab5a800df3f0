#!/usr/bin/env bash
# ============================================================================
# run_tests.sh  Build and run the listed tests
# ============================================================================
# Each line of the list: <tb> <test> <seed> [sims] [known: reason]
# tb names dv/<area>/tb_<tb>.sv with its file list tb_<tb>.f; sims is v (the
# default), a (the second simulator) or va, with r added for a random initial
# state of the design. A test marked known is a listed known issue: its
# failure is reported but does not fail the run. A test passes when its
# simulator exits with 0 and it printed TEST PASSED.
set -u
list=$1
out=$2
mkdir -p "$out"
verilator=${VERILATOR:-verilator}
jobs=${JOBS:-4}
pass=0
fail=0
known=0
declare -A built

tb_dir() {
  local f
  f=$(ls dv/*/tb_"$1".f dv/*/*/tb_"$1".f 2>/dev/null | head -n 1)
  [ -n "$f" ] && dirname "$f"
}

build_verilator() {
  local tb=$1 dir
  dir=$(tb_dir "$tb") || return 1
  [ -n "$dir" ] || return 1
  local extra=""
  [ -f "$dir/tb_$tb.c.f" ] && extra=$(cat "$dir/tb_$tb.c.f")
  # shellcheck disable=SC2086
  "$verilator" --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
    --x-assign unique --x-initial unique \
    ${VERILATOR_OPT:--O2 -CFLAGS -O1} -f "$dir/tb_$tb.f" $extra --top-module "tb_$tb" \
    -Mdir "$out/v_$tb" -o "tb_$tb" >"$out/v_$tb.build.log" 2>&1
}

run_one() {
  local sim=$1 tb=$2 test=$3 seed=$4 log=$5 rand=$6 dir extra status
  if [ "$sim" = v ]; then
    local init=""
    [ "$rand" = r ] && init="+verilator+rand+reset+2"
    # shellcheck disable=SC2086
    timeout 600 "$out/v_$tb/tb_$tb" +test="$test" +seed="$seed" +verilator+seed+"$seed" $init >"$log" 2>&1
    status=$?
  else
    dir=$(tb_dir "$tb")
    extra=""
    [ -f "$dir/tb_$tb.c.f" ] && extra=$(cat "$dir/tb_$tb.c.f")
    # shellcheck disable=SC2086
    local init=""
    [ "$rand" = r ] && init="$ALT_SIM_RAND"
    # shellcheck disable=SC2086
    timeout 900 $ALT_SIM -f "$dir/tb_$tb.f" $extra --top "tb_$tb" --seed "$seed" $init \
      +test="$test" +seed="$seed" >"$log" 2>&1
    status=$?
  fi
  [ $status = 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "^TEST FAILED" "$log"
}

while read -r tb test seed rest; do
  case "$tb" in ''|'#'*) continue ;; esac
  sims=v
  reason=""
  case "$rest" in
    known:*) reason=${rest#known: } ;;
    *' known:'*) sims=${rest%% known:*}; reason=${rest#* known: } ;;
    '') ;;
    *) sims=$rest ;;
  esac
  rand=""
  case "$sims" in *r*) rand=r; sims=${sims//r/} ;; esac
  [ -n "$sims" ] || sims=v
  for sim in $(echo "$sims" | grep -o .); do
    name="$sim:$tb/$test/$seed"
    if [ "$sim" = v ] && [ -z "${built[$tb]:-}" ]; then
      if build_verilator "$tb"; then built[$tb]=ok; else built[$tb]=bad; fi
    fi
    log="$out/${sim}_${tb}_${test}_${seed}.log"
    if [ "$sim" = v ] && [ "${built[$tb]}" = bad ]; then
      echo "build failed: $out/v_$tb.build.log" >"$log"
      ok=1
    elif run_one "$sim" "$tb" "$test" "$seed" "$log" "$rand"; then
      ok=0
    else
      ok=1
    fi
    if [ $ok = 0 ]; then
      pass=$((pass + 1))
      if [ -n "$reason" ]; then
        echo "PASS  $name (listed as known: $reason)"
      else
        echo "PASS  $name"
      fi
    elif [ -n "$reason" ]; then
      known=$((known + 1))
      echo "KNOWN $name ($reason)"
    else
      fail=$((fail + 1))
      echo "FAIL  $name, log $log"
      grep -m 5 -E "Error|ERROR|FAILED|error" "$log" | sed 's/^/      /'
    fi
    grep -h "^TARGET" "$log" | sed 's/^/      /'
  done
done <"$list"

echo "known issues failing: $known"
echo "$pass passed, $fail failed"
[ $fail = 0 ] && [ $((pass + known)) -gt 0 ]
