#!/usr/bin/env bash
# ============================================================================
# run_tests.sh  Build and run the listed tests
# ============================================================================
# Each line of the list: <tb> <test> <seed> [sims] [known: reason]
# tb names dv/<area>/tb_<tb>.sv with its file list tb_<tb>.f; sims is v (the
# default), a (the second simulator) or va, with r added for a random initial
# state of the design. A tb name ending in 64 is the LP64 build of the
# testbench without that suffix: its file list tb_<tb>.f adds the variant's
# define, and the top module and C sources are those of the base testbench.
# A test marked known is a listed known issue: its failure is reported but
# does not fail the run. A test passes when its simulator exits with 0 and it
# printed TEST PASSED. A run stopped by its wall-clock limit fails, and its log
# ends with TIMED OUT.
#
# Up to JOBS tests run at once, and each testbench is built once, before its
# first test. Results are printed in list order. With COVERAGE=1 the Verilator
# builds count line, branch and cover-point coverage, and every Verilator run
# writes its data to cov/<tb>_<test>_<seed>.dat. VERILATOR_OPT and CXX_OPT
# set the optimization of Verilator and of the C++ compiler. With CCACHE_DIR
# set, the builds compile through ccache with that cache. With BUILD_ONLY=1
# the testbenches of the list are built and no test runs.
set -u
list=$1
out=$2
mkdir -p "$out"
verilator=${VERILATOR:-verilator}
jobs=${JOBS:-4}
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1
results="$out/results"
rm -rf "$results"
mkdir -p "$results"
coverage=${COVERAGE:-0}
cov_opt=""
if [ "$coverage" = 1 ]; then
  cov_opt="--coverage-line --coverage-user dv/coverage.vlt"
  rm -rf "$out/cov"
  mkdir -p "$out/cov"
fi
vl_opt=${VERILATOR_OPT:--O2}
cxx_opt=${CXX_OPT:--O1}
build_only=${BUILD_ONLY:-0}

if [ -n "${CCACHE_DIR:-}" ]; then
  if ! command -v ccache >/dev/null 2>&1; then
    echo "CCACHE_DIR is set, but ccache is not installed"
    exit 1
  fi
  export OBJCACHE=ccache
fi

# ---- Testbenches ---------------------------------------------------------------
tb_base() {
  case "$1" in
    *64) echo "${1%64}" ;;
    *) echo "$1" ;;
  esac
}

tb_dir() {
  local f
  f=$(ls dv/*/tb_"$1".f dv/*/*/tb_"$1".f 2>/dev/null | head -n 1)
  [ -n "$f" ] && dirname "$f"
}

c_sources() {
  local dir base
  base=$(tb_base "$1")
  dir=$(tb_dir "$base") || return 0
  [ -f "$dir/tb_$base.c.f" ] && cat "$dir/tb_$base.c.f"
  return 0
}

# Large functions are split, and each generated file is compiled on its own,
# so that the files compile in parallel and a build whose Verilator output
# differs in a few files recompiles only those under ccache. A coroutine of an
# initial block cannot be split, and the files that hold one of over 20,000
# lines are compiled without optimization (dv/tb_build.mk).
build_verilator() {
  local tb=$1 dir extra base model plain
  dir=$(tb_dir "$tb") || return 1
  [ -n "$dir" ] || return 1
  extra=$(c_sources "$tb")
  base=$(tb_base "$tb")
  model="$out/v_$tb"
  # shellcheck disable=SC2086
  "$verilator" --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
    --x-assign unique --x-initial unique --output-split 5000 --output-split-cfuncs 5000 --output-groups 0 \
    $vl_opt -CFLAGS "$cxx_opt" $cov_opt -f "$dir/tb_$tb.f" $extra --top-module "tb_$base" \
    -Mdir "$model" -o "tb_$tb" >"$out/v_$tb.build.log" 2>&1 || return 1
  plain=$(awk 'FNR == 1 { start = 0 }
    /^VlCoroutine / { start = FNR }
    /^}/ && start { if (FNR - start > 20000) print FILENAME; start = 0 }' "$model"/*.cpp |
    sed 's|.*/||; s|\.cpp$||' | sort -u)
  # shellcheck disable=SC2086
  make -C "$model" -f "Vtb_$base.mk" -f "$PWD/dv/tb_build.mk" -j "$jobs" PLAIN="$(echo $plain)" \
    >>"$out/v_$tb.build.log" 2>&1
}

# The build leaves v_<tb>.ok or v_<tb>.bad, which the tests of that tb wait for
start_build() {
  local tb=$1
  rm -f "$out/v_$tb.ok" "$out/v_$tb.bad"
  (
    if build_verilator "$tb"; then touch "$out/v_$tb.ok"; else touch "$out/v_$tb.bad"; fi
  ) &
}

wait_build() {
  while [ ! -e "$out/v_$1.ok" ] && [ ! -e "$out/v_$1.bad" ]; do sleep 1; done
  [ -e "$out/v_$1.ok" ]
}

# ---- One test ------------------------------------------------------------------
run_one() {
  local sim=$1 tb=$2 test=$3 seed=$4 log=$5 rand=$6 dir extra status
  if [ "$sim" = v ]; then
    local init="" cov=""
    [ "$rand" = r ] && init="+verilator+rand+reset+2"
    [ "$coverage" = 1 ] && cov="+verilator+coverage+file+$out/cov/${tb}_${test}_${seed}.dat"
    # shellcheck disable=SC2086
    timeout 600 "$out/v_$tb/tb_$tb" +test="$test" +seed="$seed" +verilator+seed+"$seed" $init $cov >"$log" 2>&1
    status=$?
    [ $status = 124 ] && echo "TIMED OUT after 600 s of wall-clock time" >>"$log"
  else
    if [ -z "${ALT_SIM:-}" ]; then
      echo "ALT_SIM is not set, so the second simulator cannot run" >"$log"
      return 1
    fi
    dir=$(tb_dir "$tb")
    extra=$(c_sources "$tb")
    local init=""
    [ "$rand" = r ] && init="${ALT_SIM_RAND:-}"
    # shellcheck disable=SC2086
    timeout 900 $ALT_SIM -f "$dir/tb_$tb.f" $extra --top "tb_$(tb_base "$tb")" --seed "$seed" $init \
      +test="$test" +seed="$seed" >"$log" 2>&1
    status=$?
    [ $status = 124 ] && echo "TIMED OUT after 900 s of wall-clock time" >>"$log"
  fi
  [ $status = 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "^TEST FAILED" "$log"
}

# Runs one listed test and writes its verdict and report lines to a result file:
# the first word is PASS, KNOWN or FAIL.
job() {
  local index=$1 sim=$2 tb=$3 test=$4 seed=$5 rand=$6 reason=$7
  local name="$sim:$tb/$test/$seed" log="$out/${sim}_${tb}_${test}_${seed}.log" ok res
  res="$results/$index"
  if [ "$sim" = v ] && ! wait_build "$tb"; then
    echo "build failed: $out/v_$tb.build.log" >"$log"
    ok=1
  elif run_one "$sim" "$tb" "$test" "$seed" "$log" "$rand"; then
    ok=0
  else
    ok=1
  fi
  {
    if [ $ok = 0 ]; then
      if [ -n "$reason" ]; then
        echo "PASS  $name (listed as known: $reason)"
      else
        echo "PASS  $name"
      fi
    elif [ -n "$reason" ]; then
      echo "KNOWN $name ($reason)"
    else
      echo "FAIL  $name, log $log"
      grep -m 5 -E "Error|ERROR|FAILED|TIMED OUT|error" "$log" | sed 's/^/      /'
    fi
    grep -h "^TARGET" "$log" | sed 's/^/      /'
  } >"$res.tmp"
  mv "$res.tmp" "$res"
}

# ---- Schedule ---------------------------------------------------------------------
# Every testbench of the list starts building at once, so no test slot waits
# on a build that has not begun.
declare -A built
count=0
printed=0
pass=0
fail=0
known=0
tests=()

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
    if [ "$sim" = v ] && [ -z "${built[$tb]:-}" ]; then
      start_build "$tb"
      built[$tb]=1
    fi
    tests+=("$sim|$tb|$test|$seed|$rand|$reason")
  done
done <"$list"

# ---- Builds alone -------------------------------------------------------------------
if [ "$build_only" = 1 ]; then
  for tb in "${!built[@]}"; do
    if wait_build "$tb"; then
      echo "built $tb"
    else
      echo "FAIL  build of $tb, log $out/v_$tb.build.log"
      fail=$((fail + 1))
    fi
  done
  wait
  [ $fail = 0 ] && [ ${#built[@]} -gt 0 ] && exit 0
  exit 1
fi

# With the argument final, a test that left no result (its job died) fails.
print_ready() {
  local word sim tb test seed rest
  while [ $printed -lt $count ]; do
    if [ ! -e "$results/$printed" ]; then
      [ "${1:-}" = final ] || break
      IFS='|' read -r sim tb test seed rest <<<"${tests[$printed]}"
      echo "FAIL  $sim:$tb/$test/$seed, the test left no result" >"$results/$printed"
    fi
    cat "$results/$printed"
    word=$(head -c 5 "$results/$printed")
    case "$word" in
      "PASS ") pass=$((pass + 1)) ;;
      "KNOWN") known=$((known + 1)) ;;
      *) fail=$((fail + 1)) ;;
    esac
    printed=$((printed + 1))
  done
}

running_tests() {
  local n=0 pid
  for pid in "${pids[@]}"; do kill -0 "$pid" 2>/dev/null && n=$((n + 1)); done
  echo $n
}

pids=()
for entry in "${tests[@]}"; do
  IFS='|' read -r sim tb test seed rand reason <<<"$entry"
  while [ "$(running_tests)" -ge "$jobs" ]; do
    wait -n 2>/dev/null || sleep 1
    print_ready
  done
  job "$count" "$sim" "$tb" "$test" "$seed" "$rand" "$reason" &
  pids+=($!)
  count=$((count + 1))
done

while [ "$(running_tests)" -gt 0 ]; do
  wait -n 2>/dev/null || sleep 1
  print_ready
done
wait
print_ready final

echo "known issues failing: $known"
echo "$pass passed, $fail failed"
[ $fail = 0 ] && [ $((pass + known)) -gt 0 ]
