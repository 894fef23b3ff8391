#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run the Verilator testbenches
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/.."

usage() {
  echo "usage: dv/run_tests.sh [--build DIR] [--define NAME]... [--list FILE]" \
    "[--figures] [--jobs N] [--timeout SECONDS] [--seed N] [--known FILE]" \
    "[TESTBENCH_DIR...]" >&2
  exit 2
}

# ----------------------------------------------------------------------------
# Options
# ----------------------------------------------------------------------------

build_root=build/test
defines=()
top_list=tests_mid.txt
figures=0
jobs=${JOBS:-$(($(nproc) - 1))}
timeout_seconds=900
# The generated C++ of the top level is large, so it is split into many groups
# and compiled without optimization, which builds several times faster.
cores=$(nproc)
seed=1
known_file=dv/known_issues.txt

while (($#)); do
  case $1 in
    --build) build_root=$2; shift 2 ;;
    --define) defines+=("+define+$2"); shift 2 ;;
    --list) top_list=$2; shift 2 ;;
    --figures) figures=1; shift ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --known) known_file=$2; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
((jobs >= 1)) || jobs=1

if (($#)); then
  bench_dirs=("$@")
else
  bench_dirs=(dv/unit/*/ dv/top)
fi

for tool in verilator timeout make g++; do
  command -v "$tool" >/dev/null || { echo "run_tests: $tool not found on PATH" >&2; exit 1; }
done

# ----------------------------------------------------------------------------
# Known issues
# ----------------------------------------------------------------------------

# Lines read "<testbench> <plusargs> | <reason>". The key is the testbench and
# its plusargs with runs of blanks squeezed, as in the result table.
declare -A known_reason=()
setup_errors=0

squeeze() { tr -s ' \t' ' ' <<<"$1" | sed 's/^ //; s/ $//'; }

if [[ ! -f $known_file ]]; then
  echo "run_tests: $known_file is missing" >&2
  setup_errors=$((setup_errors + 1))
else
  line_number=0
  while IFS= read -r line || [[ -n $line ]]; do
    line_number=$((line_number + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ ! $line =~ ^[[:space:]]*(tb_[A-Za-z0-9_]+)[[:space:]]+([^|]*[^|[:space:]])[[:space:]]*\|[[:space:]]*([^[:space:]].*)$ ]]; then
      echo "run_tests: $known_file:$line_number: unparsed line" >&2
      setup_errors=$((setup_errors + 1))
      continue
    fi
    known_reason["$(squeeze "${BASH_REMATCH[1]} ${BASH_REMATCH[2]}")"]=${BASH_REMATCH[3]}
  done <"$known_file"
fi

# ----------------------------------------------------------------------------
# Job pool
# ----------------------------------------------------------------------------

running=0
pool_wait() {
  while ((running >= jobs)); do
    wait -n
    running=$((running - 1))
  done
}
pool_drain() {
  wait
  running=0
}

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

tag=mid
((${#defines[@]})) && tag=$(printf '%s' "${defines[@]}" | sed 's/+define+ELH_//g; s/+define+//g' | tr 'A-Z' 'a-z')

benches=()
declare -A bench_dir=() bench_list=() bench_error=()

for dir in "${bench_dirs[@]}"; do
  dir=${dir%/}
  unit=$(basename "$dir")
  bench=tb_$unit
  list=$dir/tests.txt
  [[ $dir == dv/top ]] && list=$dir/$top_list
  benches+=("$bench")
  bench_dir[$bench]=$dir
  bench_list[$bench]=$list
  for file in "$dir/tb.f" "$dir/$bench.sv" "$list"; do
    [[ -f $file ]] || bench_error[$bench]="missing $file"
  done
done

build_bench() {
  local bench=$1 dir=$2 out=$3
  rm -rf "$out/obj"
  mkdir -p "$out"
  verilator --binary --assert --timing -j "$cores" --output-groups $((4 * cores)) \
    --x-assign unique --x-initial unique \
    --Mdir "$out/obj" -o sim --top-module "$bench" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    "${defines[@]}" syn/lint_waivers.vlt -f "$dir/tb.f" >"$out/build.log" 2>&1
}

for bench in "${benches[@]}"; do
  [[ -n ${bench_error[$bench]:-} ]] && continue
  echo "build $bench ($tag)"
  pool_wait
  build_bench "$bench" "${bench_dir[$bench]}" "$build_root/$tag/$bench" &
  running=$((running + 1))
done
pool_drain

for bench in "${benches[@]}"; do
  [[ -n ${bench_error[$bench]:-} ]] && continue
  if [[ ! -x $build_root/$tag/$bench/obj/sim ]]; then
    bench_error[$bench]="build failed, see $build_root/$tag/$bench/build.log"
    tail -n 20 "$build_root/$tag/$bench/build.log" >&2
  fi
done

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

# Verdict of one test, written as "PASS" or "FAIL <reason>" to its result file.
# Exactly one line starting with PASS or FAIL must appear, and a PASS counts
# only with exit status 0.
run_test() {
  local sim=$1 log=$2 result=$3
  shift 3
  local status verdicts count
  timeout --foreground -k 10 "$timeout_seconds" "$sim" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" \
    >"$log" 2>&1 </dev/null
  status=$?
  verdicts=$(grep -E '^(PASS|FAIL)([ :]|$)' "$log")
  count=$(grep -cE '^(PASS|FAIL)([ :]|$)' "$log")
  if ((status == 124 || status == 137)); then
    echo "FAIL timed out after ${timeout_seconds} s" >"$result"
  elif ((count == 0)); then
    echo "FAIL no verdict line, exit status $status" >"$result"
  elif ((count > 1)); then
    echo "FAIL $count verdict lines" >"$result"
  elif [[ $verdicts == FAIL* ]]; then
    echo "FAIL ${verdicts#FAIL }" >"$result"
  elif ((status != 0)); then
    echo "FAIL exit status $status after PASS" >"$result"
  else
    echo "PASS" >"$result"
  fi
}

declare -A test_count=()
for bench in "${benches[@]}"; do
  [[ -f ${bench_list[$bench]} ]] || continue
  out=$build_root/$tag/$bench
  rm -rf "$out/run"
  mkdir -p "$out/run"
  index=0
  while IFS= read -r line || [[ -n $line ]]; do
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    index=$((index + 1))
    args=$(squeeze "$line")
    echo "$args" >"$out/run/$index.args"
    read -ra argv <<<"$args"
    unparsed=0
    for arg in "${argv[@]}"; do
      [[ $arg == +* ]] || unparsed=1
    done
    if [[ -n ${bench_error[$bench]:-} ]]; then
      echo "FAIL ${bench_error[$bench]}" >"$out/run/$index.result"
    elif ((unparsed)); then
      echo "FAIL unparsed line in ${bench_list[$bench]}" >"$out/run/$index.result"
    else
      pool_wait
      run_test "$out/obj/sim" "$out/run/$index.log" "$out/run/$index.result" "${argv[@]}" &
      running=$((running + 1))
    fi
  done <"${bench_list[$bench]}"
  test_count[$bench]=$index
done
pool_drain

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

passed=0
failed=0
known=0
echo
for bench in "${benches[@]}"; do
  if [[ ! -f ${bench_list[$bench]} ]]; then
    printf '%-6s %s: %s\n' FAIL "$bench" "${bench_error[$bench]}"
    failed=$((failed + 1))
    continue
  fi
  out=$build_root/$tag/$bench
  if ((test_count[$bench] == 0)); then
    printf '%-6s %s: no tests in %s\n' FAIL "$bench" "${bench_list[$bench]}"
    failed=$((failed + 1))
    continue
  fi
  for ((index = 1; index <= test_count[$bench]; index++)); do
    args=$(<"$out/run/$index.args")
    key="$bench $args"
    result=$(<"$out/run/$index.result")
    if [[ $result == PASS ]]; then
      if [[ -n ${known_reason[$key]:-} ]]; then
        printf '%-6s %s (listed as a known issue, now passes)\n' PASS "$key"
      else
        printf '%-6s %s\n' PASS "$key"
      fi
      passed=$((passed + 1))
    elif [[ -n ${known_reason[$key]:-} ]]; then
      printf '%-6s %s: %s\n' KNOWN "$key" "${result#FAIL }"
      known=$((known + 1))
    else
      printf '%-6s %s: %s (log %s)\n' FAIL "$key" "${result#FAIL }" "$out/run/$index.log"
      failed=$((failed + 1))
    fi
    if ((figures)) && [[ -f $out/run/$index.log ]]; then
      grep -E '^MEASURE ' "$out/run/$index.log" | sed 's/^/       /'
    fi
  done
done

echo
((known)) && echo "$known known issues"
((setup_errors)) && echo "$setup_errors errors in $known_file"
echo "$passed passed, $failed failed"
((failed == 0 && setup_errors == 0))
