#!/bin/bash
# Mutant runner

set -uo pipefail
cd "$(dirname "$0")/../.."

root=$(pwd)
table=dv/mutants/mutants.tsv
out=$(realpath -m "${MUTANT_OUT:-build/mutants}")
results=$out/results.tsv
jobs=${MUTANT_JOBS:-3}
limit=${MUTANT_TIMEOUT:-600}
bmc_depth=${MUTANT_BMC_DEPTH:-8}
passed=${MUTANT_PASSED:-}
proved=${MUTANT_PROVED:-}
groups=${MUTANT_GROUPS:-}
tool="python3 dv/mutants/mutants.py"

mkdir -p "$out"

usage() {
  echo "usage: run.sh ID...        run rows of the table"
  echo "       run.sh --base TEST  run a test target on an unchanged copy"
  echo "       run.sh --all        run every row whose test passes unchanged, then judge"
  echo "       run.sh --proofs     run the equivalence proofs"
  echo "       run.sh --summary    judge the results of the last runs"
  exit 2
}

# Copy the working tree without build outputs and git data
copy_tree() {
  local skip=() build
  build=$(dirname "$out")
  [ "$build" = "$root" ] && build=$out
  case "$build" in
    "$root"/*) skip=(--exclude="/${build#"$root"/}") ;;
  esac
  rm -rf "$1"
  mkdir -p "$1"
  rsync -a --exclude=/build --exclude=/.git "${skip[@]}" "$root/" "$1/"
}

# Run a target in a copy with its own build folder. The make that called this
# script passes its command line on in MAKEFLAGS, and an outside BUILD would
# put every copy's runs into one folder.
copy_make() {
  (cd "$1" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    timeout "$limit" make --no-print-directory BUILD=build "$2" > mutant.log 2>&1)
}

record() {
  (
    flock 9
    [ -s "$results" ] || printf "id\ttest\tresult\tline\tseconds\tdetail\n" > "$results"
    printf "%s\n" "$1" >> "$results"
  ) 9> "$out/results.lock"
}

# Run a proof that ended without a verdict once more as a BMC from reset.
# A k-induction whose step fails gives no trace, and its base case may be
# shorter than the first cycle in which the mutant shows.
trace_from_reset() {
  local dir=$1 log=$2 sby task
  read -r sby task < <(grep -m1 -oE '^\[formal\] [^ ]*: [^ ]+\.sby [^,]*' "$log" | cut -d' ' -f3,4)
  [ -f "$dir/dv/formal/$sby" ] || return 1
  [ "$task" = "(no" ] && task=""
  sed -E -e 's/^([a-z0-9_]+: *)?mode prove/\1mode bmc/' \
    -e "s/^([a-z0-9_]+: *)?depth [0-9]+/\\1depth $bmc_depth/" \
    -e 's/abc pdr/abc bmc3/' "$dir/dv/formal/$sby" > "$dir/dv/formal/mutant_bmc.sby"
  (cd "$dir/dv/formal" && TMPDIR=/tmp timeout "$limit" sby -f -d "$dir/build/formal/mutant-bmc" \
    mutant_bmc.sby $task) > "$dir/build/formal/mutant-bmc.log" 2>&1
  grep -q 'DONE (FAIL' "$dir/build/formal/mutant-bmc.log"
}

# Judge a failed make run, where a compile error is no kill and a test failure is
judge_failure() {
  local dir=$1 log=$2 runlog
  if grep -q '^\[tools\]' "$log"; then
    echo "build error (tool missing)"
    return
  fi
  if grep -q '^\[sim\] .*build failed' "$log"; then
    echo "build error ($(grep -E -m1 '^[^ ]+:[0-9]+: error:' "$dir"/build/sim/*/build.log 2>/dev/null \
      | sed 's|.*/||' | cut -c1-120))"
    return
  fi
  if grep -q '^\[vl\] .*build failed' "$log"; then
    echo "build error ($(grep -m1 '%Error' "$dir"/build/vl/*/build.log 2>/dev/null | cut -c1-120))"
    return
  fi
  # Take a proof's verdict, where only a counterexample kills
  if grep -q '^\[formal\] [^ ]*: [A-Z]* in ' "$log"; then
    local proof
    proof=$(grep -m1 -E '^\[formal\] [^ ]*: [A-Z]+ in ' "$log" | sed 's/^\[formal\] //; s/, log .*//')
    case "$proof" in
      *": FAIL in "*)
        echo "killed ($proof: $(grep -m1 -oE 'Assert(ion)? failed[^(]*' "$dir"/build/formal/*.log 2>/dev/null \
          | cut -c1-120))"
        ;;
      *": TIMEOUT in "*) echo "timeout ($proof, no kill)" ;;
      *": ERROR in "*) echo "build error ($proof)" ;;
      *": UNKNOWN in "*)
        if trace_from_reset "$dir" "$log"; then
          echo "killed ($proof, and a BMC of depth $bmc_depth fails: $(grep -m1 -oE 'Assert(ion)? failed[^(]*' \
            "$dir"/build/formal/mutant-bmc.log | cut -c1-120))"
        else
          echo "inconclusive ($proof, and no trace from reset within depth $bmc_depth, no kill)"
        fi
        ;;
      *) echo "inconclusive ($proof, no kill)" ;;
    esac
    return
  fi
  runlog=$(grep -o 'log build/sim/[^)]*' "$log" | tail -n 1 | cut -d' ' -f2)
  if [ -z "$runlog" ] || [ ! -f "$dir/$runlog" ]; then
    echo "build error (no simulation log)"
    return
  fi
  if grep -Eq '^[^ ]+:[0-9]+: error:' "$dir/$runlog"; then
    echo "build error ($(grep -E -m1 '^[^ ]+:[0-9]+: error:' "$dir/$runlog" | sed 's|.*/||' | cut -c1-120))"
    return
  fi
  local first
  first=$(grep -E -m1 'TEST FAILED|ERROR|Error|FATAL|Fatal|watchdog' "$dir/$runlog" | sed "s|$dir/||" | cut -c1-160)
  echo "killed ($(basename "$(dirname "$runlog")"): ${first:-no pass line})"
}

run_row() {
  local id=$1 row file test dir where start rc verdict seconds
  row=$($tool row --table "$table" "$id") || { echo "[mutant] $id: no such row"; return 1; }
  file=$(cut -f2 <<< "$row")
  test=$(cut -f7 <<< "$row")
  dir=$out/$id

  echo "[mutant] $id: $file:$(cut -f3 <<< "$row") against $test"

  # Retry a build error once on a fresh copy, because the tree may have been
  # caught in the middle of another write
  for attempt in 1 2; do
    copy_tree "$dir"
    where=$($tool apply --table "$table" --tree "$dir" "$id")
    if [ "$where" = "gone" ]; then
      echo "[mutant] $id: line gone"
      record "$id	$test	line gone	-	0	old text not found in $file"
      echo "line gone" > "$out/$id.result"
      return 0
    fi
    diff "$root/$file" "$dir/$file" \
      | grep '^[<>]' | sed "s/^/[mutant] $id: /"

    start=$(date +%s)
    copy_make "$dir" "$test"
    rc=$?
    seconds=$(($(date +%s) - start))
    rm -rf "$dir/build/sim-cache"
    if [ $rc -eq 0 ]; then
      verdict="survived"
    elif [ $rc -eq 124 ]; then
      verdict="timeout after ${limit} s (no kill)"
    else
      verdict=$(judge_failure "$dir" "$dir/mutant.log")
    fi
    case "$verdict" in
      "build error"*) [ $attempt -eq 1 ] && echo "[mutant] $id: $verdict, copying again" ;;
      *) break ;;
    esac
  done
  echo "[mutant] $id: $verdict (${seconds} s)"
  record "$id	$test	${verdict%% (*}	$where	$seconds	$verdict"
  echo "${verdict%% (*}" > "$out/$id.result"
}

# A target that passed in the last make test of this build folder, or a
# proof that passed in its last make formal, with no source changed since,
# needs no second run on an unchanged copy. A group target of MUTANT_GROUPS
# (target=part,part) needs every part passed.
passed_by_test() {
  local test=$1 parts=$1 group part mark
  for group in $groups; do
    [ "${group%%=*}" = "$test" ] && parts=${group#*=}
  done
  for part in ${parts//,/ }; do
    case "$part" in
      formal-*)
        mark=$proved/${part#formal-}.result
        [ -n "$proved" ] && [ -f "$mark" ] && grep -q ' PASS ' "$mark" || return 1
        ;;
      *)
        mark=$passed/$part.pass
        [ -n "$passed" ] && [ -f "$mark" ] && [ ! -f "$passed/$part.fail" ] || return 1
        ;;
    esac
    [ -z "$(find rtl dv tools Makefile -newer "$mark" -not -path 'dv/mutants/*' -print -quit)" ] \
      || return 1
  done
}

run_base() {
  local test=$1 dir=$out/base-$1 rc start seconds
  if passed_by_test "$test"; then
    echo pass > "$out/base-$test.result"
    echo "[mutant] $test passed in the last make test, not run again"
    return
  fi
  echo "[mutant] unchanged copy against $test"
  copy_tree "$dir"
  start=$(date +%s)
  copy_make "$dir" "$test"
  rc=$?
  seconds=$(($(date +%s) - start))
  rm -rf "$dir/build/sim-cache"
  if [ $rc -eq 0 ]; then
    echo pass > "$out/base-$test.result"
    echo "[mutant] $test passes unchanged (${seconds} s)"
  else
    echo fail > "$out/base-$test.result"
    echo "[mutant] $test fails unchanged (exit $rc, ${seconds} s), its rows are not run"
  fi
}

# Prove the mutants that the table calls equivalent
run_proof() {
  local name=$1
  if (cd dv/mutants/proofs && timeout "$limit" sby -f -d "$out/proofs/$name" "$name.sby" \
    > "$out/proofs/$name.log" 2>&1); then
    echo "[mutant] proof $name: pass"
  else
    echo "[mutant] proof $name: FAILED, see $out/proofs/$name.log"
    return 1
  fi
}

run_proofs() {
  command -v sby >/dev/null || { echo "[mutant] sby not found, equivalence proofs cannot run"; return 1; }
  mkdir -p "$out/proofs"
  ls dv/mutants/proofs/*.sby | xargs -n 1 basename | sed 's/\.sby$//' \
    | xargs -P "$jobs" -I{} bash -c 'run_proof "$1"' _ {}
}

# Judge every row: survivors need an equivalence proof or a waiver in the table
summary() {
  local bad=0 killed=0 skipped=0 accepted=0 id test outcome result
  while read -r id test outcome; do
    if [ ! -f "$out/base-$test.result" ] || [ "$(cat "$out/base-$test.result")" != pass ]; then
      echo "[mutant] $id: NOT RUN, $test does not pass unchanged"
      bad=$((bad + 1))
      continue
    fi
    result=$(cat "$out/$id.result" 2>/dev/null || echo "no result")
    case "$result" in
      killed)
        killed=$((killed + 1))
        ;;
      survived)
        if [ "$outcome" = equivalent ] || [ "$outcome" = waived ]; then
          echo "[mutant] $id: survived, $outcome in the table"
          accepted=$((accepted + 1))
        else
          echo "[mutant] $id: SURVIVED $test"
          bad=$((bad + 1))
        fi
        ;;
      "line gone")
        echo "[mutant] $id: line gone, remove the row from the table"
        skipped=$((skipped + 1))
        ;;
      *)
        echo "[mutant] $id: $result"
        bad=$((bad + 1))
        ;;
    esac
  done < <($tool ids --table "$table")
  echo "[mutant] $killed killed, $accepted equivalent or waived, $skipped not run, $bad failing"
  [ $bad -eq 0 ]
}

[ $# -ge 1 ] || usage
export -f run_row run_base run_proof passed_by_test copy_tree copy_make record judge_failure trace_from_reset
export root table out results limit tool passed proved groups jobs bmc_depth

case "$1" in
  --base)
    [ $# -eq 2 ] || usage
    run_base "$2"
    ;;
  --summary)
    summary
    ;;
  --all)
    # Two runs would share the copies under build/mutants
    exec 8> "$out/run.lock"
    flock -n 8 || { echo "[mutant] another mutant run holds $out/run.lock"; exit 1; }
    rm -f "$results" "$out"/*.result
    $tool ids --table "$table" | cut -d' ' -f2 | sort -u \
      | xargs -P "$jobs" -I{} bash -c 'run_base "$1"' _ {}
    $tool ids --table "$table" | while read -r id test outcome; do
      [ "$(cat "$out/base-$test.result")" = pass ] && echo "$id"
    done | xargs -r -P "$jobs" -I{} bash -c 'run_row "$1"' _ {}
    proofs=0
    run_proofs || proofs=1
    summary && [ $proofs -eq 0 ]
    ;;
  --proofs)
    run_proofs
    ;;
  -*)
    usage
    ;;
  *)
    status=0
    for id in "$@"; do
      run_row "$id" || status=1
    done
    exit $status
    ;;
esac
