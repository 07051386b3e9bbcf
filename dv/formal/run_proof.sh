#!/usr/bin/env bash
# Run one SymbiYosys proof and print its result line
# Usage: run_proof.sh BUILD_DIR NAME SBY_FILE [TASK]
set -u

build_dir=$1
name=$2
sby_file=$3
task=${4:-}

here=$(cd "$(dirname "$0")" && pwd)
if [ ! -f "$here/$sby_file" ]; then
  echo "formal $name FAIL (no file $sby_file)"
  exit 1
fi
mkdir -p "$build_dir"
work=$(cd "$build_dir" && pwd)/$name
log=$work.log

# The proof kind comes from the file: mode bmc is bounded at its depth
if grep -Eq '^mode[[:space:]]+bmc' "$here/$sby_file"; then
  # A depth may be given for one task as "task: depth N"
  depth=$(awk -v task="${task}:" '$1 == "depth" || ($1 == task && $2 == "depth") { print $NF }' \
    "$here/$sby_file" | tail -1)
  kind="bounded, depth ${depth}"
else
  kind="full proof"
fi

start=$(date +%s)
(cd "$here" && sby -f -d "$work" "$sby_file" $task) > "$log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

status=$(awk 'NR == 1 { print $1 }' "$work/status" 2>/dev/null)
if [ "$rc" -eq 0 ] && [ "$status" = "PASS" ]; then
  result=PASS
else
  result=FAIL
  [ -n "$status" ] || status=ERROR
fi

printf 'formal %-14s %s (%s) %ss\n' "$name" "$result" "$kind" "$seconds"
if [ "$result" != PASS ]; then
  echo "  sby ended with ${status}, rc ${rc}; log in ${log}"
  grep -E 'failed assertion|ERROR|error:' "$log" | head -5 | sed 's/^/  /'
  exit 1
fi
