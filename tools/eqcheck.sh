#!/usr/bin/env bash
# ============================================================================
# eqcheck.sh : equivalence check of one netlist against the RTL
# ============================================================================
set -o pipefail -eu

# Words: work folder, netlist, stages folder, RTL file list, top, clock, reset,
# wall budget in seconds, threads, then the Liberty files
if [ $# -lt 10 ]; then
  echo "usage: $0 WORK NETLIST STAGES FILELIST TOP CLOCK RESET BUDGET THREADS LIB..." >&2
  exit 5
fi
work=$1 netlist=$2 stages=$3 file_list=$4 top=$5 clock=$6 reset=$7 budget=$8 threads=$9
shift 9
libraries=("$@")
here=$(cd "$(dirname "$0")" && pwd -P)

for input in "$netlist" "$file_list" "${libraries[@]}"; do
  [ -f "$input" ] || { echo "error: $input is missing" >&2; exit 5; }
done
[ -f "$stages/ladder.txt" ] || { echo "error: no synthesis stages in $stages" >&2; exit 5; }

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
# The checker refuses inputs in its own folder and paths through links, so
# the inputs are copied one folder below a work folder named by its real path.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_options=()
for library in "${libraries[@]}"; do
  lib_options+=(--lib "$library")
done
gatesyn ref --top "$top" "${lib_options[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1 ||
  { tail -n 20 "$work/ref.log"; echo "error: the reference was not written" >&2; exit 5; }

liberty=$(printf "'%s', " "${libraries[@]}")
sed -e "s#@TOP@#$top#g" -e "s#@LIBERTY@#${liberty%, }#" -e "s#@CLOCK@#$clock#" \
  -e "s#@RESET@#$reset#" -e "s#@BUDGET@#$budget#" -e "s#@THREADS@#$threads#" \
  "$here/eqcheck_job.yaml" > "$work/job.yaml"

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Only exit 0 is a proof. A time-out or exit 2 (no answer) fails as well.
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
grep -h 'Verdict' "$work/run.log" "$work/eqcheck.log" 2>/dev/null | tail -n 1 || true
case $status in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job, library or reference refused" ;;
  *) verdict="checker did not run" ;;
esac
echo "equivalence $(basename "$work"): $verdict (exit $status) in $seconds s"
exit $status
