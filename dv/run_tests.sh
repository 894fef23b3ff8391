#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : build and run the Verilator testbenches
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/.."

usage() {
  echo "usage: dv/run_tests.sh [--build DIR] [--define NAME]... [--list FILE]" \
    "[--reduced] [--figures] [--jobs N] [--timeout SECONDS] [--seed N]" \
    "[--known FILE] [--sim-threads N] [--coverage] [TESTBENCH_DIR...]" >&2
  exit 2
}

# ----------------------------------------------------------------------------
# Options
# ----------------------------------------------------------------------------

build_root=build/test
defines=()
top_list=tests_mid.txt
reduced=0
figures=0
jobs=${JOBS:-$(($(nproc) - 1))}
timeout_seconds=900
# The generated C++ of the top level is large, so it is split into many
# groups. The top level gets every core for its compile, a unit testbench two.
# Verilator's gate optimization is turned off because it took nine of the ten
# minutes of the top level's conversion and did not make its tests faster.
cores=${BUILD_CORES:-$(nproc)}
seed=1
known_file=dv/known_issues.txt
# Simulation threads of a top-level model, for the full-preset measurements
sim_threads=1
# Line and cover-property counts, one data file beside each test's log
coverage=0

while (($#)); do
  case $1 in
    --build) build_root=$2; shift 2 ;;
    --define) defines+=("+define+$2"); shift 2 ;;
    --list) top_list=$2; shift 2 ;;
    --reduced) reduced=1; shift ;;
    --figures) figures=1; shift ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --known) known_file=$2; shift 2 ;;
    --sim-threads) sim_threads=$2; shift 2 ;;
    --coverage) coverage=1; shift ;;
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

for tool in verilator timeout make g++ flock; do
  command -v "$tool" >/dev/null || { echo "run_tests: $tool not found on PATH" >&2; exit 1; }
done

# Compiles go through ccache where it is installed, because every model
# compiles the same Verilator runtime and dv/mutants/run.sh compiles the same
# unit models again. The cache sits in the build folder, shared with the
# mutants, so it lasts one clean run.
objcache=
if command -v ccache >/dev/null; then
  objcache=ccache
  export CCACHE_DIR CCACHE_DEPEND=1 CCACHE_NOCOMPRESS=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  CCACHE_DIR=$(dirname "$(realpath -m "$build_root")")/ccache
fi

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

# A pipe holds one token per free job slot, so the builds and the tests of all
# models share one pool and a model's tests start as soon as it is built.
pool_pipe=$(mktemp -u)
mkfifo "$pool_pipe"
exec {pool_fd}<>"$pool_pipe"
rm -f "$pool_pipe"
for ((slot = 0; slot < jobs; slot++)); do
  printf x >&"$pool_fd"
done
acquire() { read -r -n 1 -u "$pool_fd" _; }
release() { printf x >&"$pool_fd"; }

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------

# A model is one testbench built with one define set, and every test of its
# list runs on it. Its name is "<tag>/<testbench>".
tag=mid
((${#defines[@]})) && tag=$(printf '%s' "${defines[@]}" | sed 's/+define+ELH_//g; s/+define+//g' | tr 'A-Z' 'a-z')

models=()
declare -A model_bench=() model_dir=() model_list=() model_defines=() model_error=()

add_model() {
  local model_tag=$1 dir=$2 list=$3 model_define_set=$4
  local bench model
  bench=tb_$(basename "$dir")
  model=$model_tag/$bench
  models+=("$model")
  model_bench[$model]=$bench
  model_dir[$model]=$dir
  model_list[$model]=$list
  model_defines[$model]=$model_define_set
  for file in "$dir/tb.f" "$dir/$bench.sv" "$list"; do
    [[ -f $file ]] || model_error[$model]="missing $file"
  done
}

ordered_dirs=()
for dir in "${bench_dirs[@]}"; do
  [[ ${dir%/} == dv/top ]] && ordered_dirs+=("${dir%/}")
done
for dir in "${bench_dirs[@]}"; do
  [[ ${dir%/} == dv/top ]] || ordered_dirs+=("${dir%/}")
done

# Top-level models go first, as they take longest to build and to run.
for dir in "${ordered_dirs[@]}"; do
  list=$dir/tests.txt
  [[ $dir == dv/top ]] && list=$dir/$top_list
  add_model "$tag" "$dir" "$list" "${defines[*]}"
  # Reduced builds run their own top-level list, where one exists.
  if ((reduced)) && [[ $dir == dv/top ]]; then
    for build in no_nonmin no_sleep no_counters; do
      list=dv/top/tests_$build.txt
      [[ -f $list ]] && add_model "$build" dv/top "$list" "+define+ELH_${build^^}"
    done
  fi
done

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------

build_model() {
  local model=$1 out=$2
  local bench=${model_bench[$model]} dir=${model_dir[$model]} threads=2 opt=-O0 big
  local -a model_define_args=() thread_args=() coverage_args=() unroll_args=() big_files=()
  read -ra model_define_args <<<"${model_defines[$model]}"
  ((coverage)) && coverage_args=(--coverage-line --coverage-user dv/coverage/scope.vlt)
  [[ $dir == dv/top ]] && threads=2 && opt=-O1
  [[ $dir == dv/top && ${model%%/*} == "$tag" ]] && threads=$main_threads
  # A reduced build runs only a few tests, so its model is compiled at -Og,
  # which took a third less compile time than -O1 for a run a quarter longer.
  [[ $dir == dv/top && ${model%%/*} != "$tag" ]] && opt=-Og
  [[ $dir == dv/top ]] && ((sim_threads > 1)) && thread_args=(--threads "$sim_threads")
  # The full-preset top keeps loops of more than 7 passes rolled (tiles, VCs,
  # ports, input queues), because unrolled in each instance they took its
  # conversion past 21 GB. Rolled, it needs about 9 GB.
  [[ $dir == dv/top && ${model_defines[$model]} == *ELH_PRESET_FULL* ]] && unroll_args=(--unroll-count 7)
  rm -rf "$out/obj"
  mkdir -p "$out"
  verilator --cc --exe --main --assert --timing -j "$threads" --output-groups $((4 * threads)) -fno-gate \
    --x-assign unique --x-initial unique "${thread_args[@]}" "${coverage_args[@]}" "${unroll_args[@]}" \
    --Mdir "$out/obj" -o sim --top-module "$bench" \
    "${model_define_args[@]}" syn/lint_waivers.vlt dv/common/shared_code.vlt -f "$dir/tb.f" \
    >"$out/build.log" 2>&1 || return 1

  # Per-file flags. The top level's tests run five times faster at -O1, but
  # the testbench's initial process becomes one function of several MB that
  # gcc takes too long to optimize. Its 12 MB file took 15 minutes at -Og and
  # one at -O0, so files past 8 MB stay at -O0 and include the precompiled
  # header's source. The 6.5 MB file after it compiles in two minutes at -O1
  # and makes the tests 9% faster, so it keeps the model's level. Such a
  # file can take gigabytes to compile, so one is compiled at a time.
  while IFS= read -r big; do
    big_files+=("$big")
  done < <(find "$out/obj" -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' -size +8M -printf '%f\n')

  # Verilator folds the generated files into output groups by size, and with
  # eight groups it put the largest file into the group of the evaluation
  # code, where it was compiled at -Og. Each large file is taken out of its
  # group. Its flags are private, because make would otherwise pass them on
  # to the precompiled header when a large file is the first to need it.
  for big in "${big_files[@]}"; do
    sed -i "/^#include \"$big\"\$/d" "$out/obj/V${bench}"_vm_classes_*.cpp
    grep -q "^  ${big%.cpp} \\\\\$" "$out/obj/V${bench}_classes.mk" ||
      sed -i "/^VM_CLASSES_FAST += \\\\\$/a\\  ${big%.cpp} \\\\" "$out/obj/V${bench}_classes.mk"
  done
  {
    echo "OPT_FAST = $opt"
    echo "OPT_SLOW = -O0"
    echo "OPT_GLOBAL = $opt"
    echo "OBJCACHE = $objcache"
    # gcc writes a different header image on every run, so at equal levels
    # the slow one waits for the fast one and is then taken from the cache,
    # which keeps the objects that use it equal to those of the mutants.
    [[ $opt == -O0 ]] && echo "V${bench}__pch.h.slow.gch: V${bench}__pch.h.fast.gch"
    for big in "${big_files[@]}"; do
      echo "${big%.cpp}.o: private OPT_FAST = -O0"
      echo "${big%.cpp}.o: private VK_PCH_I_FAST = -include V${bench}__pch.h"
      echo "${big%.cpp}.o: private OBJCACHE = flock $big_lock $objcache"
    done
  } >"$out/obj/opt.mk"
  make -C "$out/obj" -j "$threads" -f "V$bench.mk" -f opt.mk sim >>"$out/build.log" 2>&1
}

big_lock=$(realpath -m "$build_root")/big_file.lock

# The main top-level model gets every core for its compile, or half of them
# beside the reduced models, because its tests are the longest and wait for
# it. Every other model compiles with two.
main_threads=$cores
((reduced)) && main_threads=$((cores / 2))
((main_threads >= 2)) || main_threads=2

# Verdict of one test, written as "PASS" or "FAIL <reason>" to its result file.
# Exactly one line starting with PASS or FAIL must appear, and a PASS counts
# only with exit status 0.
run_test() {
  local sim=$1 log=$2 result=$3
  shift 3
  local status verdicts count
  local -a coverage_args=()
  rm -f "${log%.log}.dat" "${result%.result}.verdict"
  ((coverage)) && coverage_args=(+verilator+coverage+file+"${log%.log}.dat")
  timeout --foreground -k 10 "$timeout_seconds" "$sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    "${coverage_args[@]}" "$@" >"$log" 2>&1 </dev/null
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
    : >"${result%.result}.verdict"
  elif ((status != 0)); then
    echo "FAIL exit status $status after PASS" >"$result"
  else
    echo "PASS" >"$result"
  fi
}

# One model's build and then its tests in list order, each test taking a slot
# of the pool. A failed build fails every test of its list.
run_model() {
  local model=$1 out=$build_root/$1 index=0 line args unparsed arg
  local -a argv
  if [[ -z ${model_error[$model]:-} ]]; then
    acquire
    build_model "$model" "$out"
    release
    if [[ ! -x $out/obj/sim ]]; then
      model_error[$model]="build failed, see $out/build.log"
      tail -n 20 "$out/build.log" >&2
    fi
  fi
  rm -rf "$out/run"
  mkdir -p "$out/run"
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
    if [[ -n ${model_error[$model]:-} ]]; then
      echo "FAIL ${model_error[$model]}" >"$out/run/$index.result"
    elif ((unparsed)); then
      echo "FAIL unparsed line in ${model_list[$model]}" >"$out/run/$index.result"
    else
      acquire
      { run_test "$out/obj/sim" "$out/run/$index.log" "$out/run/$index.result" "${argv[@]}"; release; } &
    fi
  done <"${model_list[$model]}"
  echo "$index" >"$out/run/count"
  wait
}

for model in "${models[@]}"; do
  [[ -f ${model_list[$model]} ]] || continue
  echo "build $model"
  mkdir -p "$build_root/$model"
  run_model "$model" &
  # Give each model a moment to take its slot, so the pool serves models in order
  sleep 0.2
done
wait

declare -A test_count=()
for model in "${models[@]}"; do
  [[ -f ${model_list[$model]} ]] || continue
  count_file=$build_root/$model/run/count
  test_count[$model]=0
  [[ -f $count_file ]] && test_count[$model]=$(<"$count_file")
done

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

passed=0
failed=0
known=0
echo
for model in "${models[@]}"; do
  bench=${model_bench[$model]}
  # A reduced build's tests are keyed with its define, as in the known issues.
  name=$bench
  [[ ${model%%/*} != "$tag" ]] && name+=" ${model_defines[$model]}"
  if [[ ! -f ${model_list[$model]} ]]; then
    printf '%-6s %s: %s\n' FAIL "$name" "${model_error[$model]}"
    failed=$((failed + 1))
    continue
  fi
  out=$build_root/$model
  if ((test_count[$model] == 0)); then
    printf '%-6s %s: no tests in %s\n' FAIL "$name" "${model_list[$model]}"
    failed=$((failed + 1))
    continue
  fi
  for ((index = 1; index <= test_count[$model]; index++)); do
    args=$(<"$out/run/$index.args")
    key="$name $args"
    result="FAIL no result"
    [[ -f $out/run/$index.result ]] && result=$(<"$out/run/$index.result")
    if [[ $result == PASS ]]; then
      if [[ -n ${known_reason[$key]:-} ]]; then
        printf '%-6s %s (listed as a known issue, now passes)\n' PASS "$key"
      else
        printf '%-6s %s\n' PASS "$key"
      fi
      passed=$((passed + 1))
    elif [[ -n ${known_reason[$key]:-} && -f $out/run/$index.verdict ]]; then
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
