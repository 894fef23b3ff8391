#!/usr/bin/env bash
# ============================================================================
# eqy.sh : equivalence proofs of surviving mutants
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/../.."

usage() {
  echo "usage: dv/mutants/eqy.sh [--build DIR] [--timeout SECONDS] [--new TEXT] ID..." >&2
  exit 2
}

build_root=build/eqy
timeout_seconds=900
new_override=

while (($#)); do
  case $1 in
    --build) build_root=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --new) new_override=$2; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
(($#)) || usage

for tool in eqy yosys sby timeout awk; do
  command -v "$tool" >/dev/null || { echo "eqy: $tool not found on PATH" >&2; exit 1; }
done

source dv/mutants/apply.sh

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# The file lists nest one level deep, as in syn/config.mk. The macro models
# stand in for the PDK's RAMs under SYNTHESIS, and each proof names its own
# model of the gate cell.
source_list() {
  local root=$1
  awk '/^-f /{while ((getline line < $2) > 0) print line; next} {print}' rtl/elh.f |
    sed "s#^#$root/#" | tr '\n' ' '
  echo "$root/syn/asap7_macros.sv"
}

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

status=0
for id in "$@"; do
  config=dv/mutants/eqy/$id.eqy
  row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
  if [[ ! -f $config || -z $row ]]; then
    echo "EQY $id FAIL: no $config or no table row"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ _ file line _ _ old new _ <<<"$row"
  [[ -n $new_override ]] && new=$new_override

  work=$(realpath -m "$build_root/$id")
  rm -rf "$work"
  mkdir -p "$work/gate"
  cp -r rtl syn "$work/gate/"
  if ! changed=$(apply_mutant "$work/gate/$file" "$line" "$old" "$new"); then
    echo "EQY $id FAIL: line not found in $file"
    status=1
    continue
  fi

  gold_files=$(source_list "$PWD")
  gate_files=$(source_list "$work/gate")
  sed -e "s#@GOLD_FILES@#$gold_files#" -e "s#@GATE_FILES@#$gate_files#" \
    -e "s#@GOLD@#$PWD#g" -e "s#@GATE@#$work/gate#g" -e "s#@EQY@#$PWD/dv/mutants/eqy#g" \
    "$config" >"$work/$id.eqy"

  start=$SECONDS
  timeout -k 10 "$timeout_seconds" eqy -f -j 2 -d "$work/run" "$work/$id.eqy" >"$work/eqy.log" 2>&1
  result=$?
  elapsed=$((SECONDS - start))
  if ((result == 0)) && grep -q 'DONE (PASS' "$work/eqy.log"; then
    echo "EQY $id PASS: equivalent, $file line $changed, ${elapsed} s"
  elif ((result == 124 || result == 137)); then
    echo "EQY $id FAIL: no result after $timeout_seconds s"
    status=1
  else
    echo "EQY $id FAIL: $(grep -m1 -E 'Failed to prove|ERROR|rror' "$work/eqy.log" || echo "exit status $result"), see $work/eqy.log"
    status=1
  fi
done
exit $status
