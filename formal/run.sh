#!/usr/bin/env bash
# ============================================================================
# run.sh : run every formal proof into a build folder
# ============================================================================

set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)

for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla; do
  command -v "$tool" >/dev/null || { echo "error: $tool is not on PATH" >&2; exit 1; }
done

# ABC hangs with a long TMPDIR
export TMPDIR=/tmp

shopt -s nullglob
proofs=("$here"/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "error: no .sby files in $here" >&2
  exit 1
fi

failed=0
summary="$build/summary.txt"
: >"$summary"

# Every task of a proof must end in PASS. An error, a time-out or an
# undecided result counts as a failure.
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  (cd "$here" && sby -f -j 2 --prefix "$build/$name" "$sby_file") >"$build/$name.log" 2>&1
  status=$?

  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$/d;p}' "$sby_file" | awk '{print $1}')
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    if [ "$task" = "-" ]; then dir="$build/$name"; else dir="$build/${name}_$task"; fi
    result=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
    [ -n "$result" ] || result="MISSING"
    elapsed=$(sed -n 's/.*summary: Elapsed clock time .*(\([0-9]*\)).*/\1/p' "$dir/logfile.txt" 2>/dev/null | tail -1)
    [ -n "$elapsed" ] || elapsed="-"
    printf '%-18s %-8s %-8s %5s s\n' "$name" "$task" "$result" "$elapsed" | tee -a "$summary"
    [ "$result" = "PASS" ] || failed=1
  done
  [ $status -eq 0 ] || failed=1
done

if [ $failed -ne 0 ]; then
  echo "formal: FAIL (see $build)" >&2
  exit 1
fi
echo "formal: all proofs passed"
