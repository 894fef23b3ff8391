#!/usr/bin/env bash
# ============================================================================
# run.sh : one SymbiYosys task and its verdict line
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/../.."

if (($# != 4)); then
  echo "usage: dv/formal/run.sh BUILD_DIR PROOF TASK TIMEOUT_SECONDS" >&2
  exit 2
fi

build=$1
proof=$2
task=$3
limit=$4
sby_file=dv/formal/$proof.sby
work=$build/${proof}_$task
result=$build/${proof}_$task.result

mkdir -p "$build"
rm -f "$result"

# ----------------------------------------------------------------------------
# Settings of the task
# ----------------------------------------------------------------------------
option() {
  sed -n "s/^$task: *$1 *//p; s/^$1 *//p" "$sby_file" | head -n 1
}

mode=$(option mode)
depth=$(option depth)
engine=$(awk -v task="$task" '
  /^\[/ { section = $0; next }
  section == "[engines]" && NF {
    if ($1 == task ":") { $1 = ""; sub(/^ /, ""); print; exit }
    if ($1 !~ /:$/) { print; exit }
  }' "$sby_file")

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
start=$SECONDS
TMPDIR=/tmp timeout "$limit" sby -f -d "$work" "$sby_file" "$task" >"$work.log" 2>&1
rc=$?
elapsed=$((SECONDS - start))

status=$(awk '{print $1; exit}' "$work/status" 2>/dev/null)
if ((rc == 124)); then
  status=TIMEOUT
elif [[ -z $status ]]; then
  status=ERROR
fi

# ----------------------------------------------------------------------------
# Verdict line
# ----------------------------------------------------------------------------
case $mode in
  prove)
    if [[ $engine == abc\ pdr* ]]; then
      kind="unbounded, $engine"
    else
      kind="induction depth $depth, $engine"
    fi
    ;;
  bmc) kind="bounded depth $depth, $engine" ;;
  cover)
    # The summary lists only the first five traces, so the engine's own lines
    # are counted.
    reached=$(grep -c 'engine_[0-9]*: .* Reached cover statement' "$work/logfile.txt" 2>/dev/null)
    missed=$(grep -c 'engine_[0-9]*: .* Unreached cover statement' "$work/logfile.txt" 2>/dev/null)
    kind="${reached:-0} reached, ${missed:-0} unreached within depth $depth, $engine"
    ;;
  *) kind="unknown mode '$mode'"; status=ERROR ;;
esac

[[ $status == PASS ]] || verdict=FAIL
printf '%-4s  %-12s %-6s %s, %d s\n' "${verdict:-PASS}" "$proof" "$task" "$kind" "$elapsed" | tee "$result"
[[ $status == PASS ]] || { echo "      $status, see $work.log" | tee -a "$result"; exit 1; }
