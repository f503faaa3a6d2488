#!/usr/bin/env bash
# Run one formal proof

set -u

if [ $# -lt 3 ]; then
  echo "usage: $0 NAME SBY_FILE TASK [BUILD]" >&2
  exit 2
fi

name=$1
sby_file=$2
task=$3
build=${4:-build}
limit=${FORMAL_LIMIT:-330}

root=$(cd "$(dirname "$0")/../.." && pwd)
case $build in
  /*) ;;
  *) build=$root/$build ;;
esac

# Keep temporary files on a short path, because abc can stall on a long one
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "[formal] $name: sby not found"; exit 1; }

out=$build/formal/$name
rm -rf "$out"
mkdir -p "$build/formal"

echo "[formal] $name: $sby_file ${task:-(no task)}, limit ${limit} s"
start=$(date +%s)
(cd "$root/dv/formal" && timeout "$limit" sby -f -d "$out" "$sby_file" $task) > "$build/formal/$name.log" 2>&1
rc=$?
elapsed=$(( $(date +%s) - start ))

# Take the verdict from the last status line
verdict=$(grep -oE 'DONE \([A-Z]+' "$build/formal/$name.log" | tail -n 1 | sed 's/DONE (//')
[ $rc -eq 124 ] && verdict=TIMEOUT
[ -n "$verdict" ] || verdict=ERROR

echo "$name $verdict $elapsed" > "$build/formal/$name.result"
if [ "$verdict" = PASS ] && [ $rc -eq 0 ]; then
  echo "[formal] $name: PASS in $elapsed s"
  exit 0
fi

echo "[formal] $name: $verdict in $elapsed s, log $build/formal/$name.log"
grep -E 'failed assertion|ERROR|error:' "$build/formal/$name.log" | head -n 10
exit 1
