#!/bin/sh
# Synthesis timing check

name=$1
dir=$2
shift 2
status=0

say() {
  echo "[synth] $name: $*"
}

fail() {
  say "$*"
  status=1
}

number='^-?[0-9]+(\.[0-9]+)?$'

# Show the estimate and the latest path
grep -E '\[FLOW-04[06]\]' "$dir/synth.log" 2>/dev/null

# Judge the layout estimate
estimate=$(grep -F '[FLOW-040]' "$dir/synth.log" 2>/dev/null | tail -n 1)
if [ -z "$estimate" ]; then
  fail "no FLOW-040 estimate in $dir/synth.log"
elif echo "$estimate" | grep -q ' is met '; then
  say "estimate meets the clock"
else
  fail "estimate misses the clock"
fi

# Read the slack figures of the netlist report
if [ -r "$dir/results.txt" ]; then
  grep -E '^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ' \
    "$dir/results.txt" | sed "s/^/[synth] $name: /"
  worst=$(awk '/^worst slack / { print $3 }' "$dir/results.txt")
  total=$(awk '/^total negative slack / { print $4 }' "$dir/results.txt")
else
  worst=
  total=
  fail "no $dir/results.txt"
fi

# Judge the worst and total negative slack
if ! echo "$worst" | grep -Eq "$number"; then
  fail "worst slack unreadable in results.txt ('$worst')"
elif awk -v slack="$worst" 'BEGIN { exit !(slack < 0) }'; then
  fail "report worst slack $worst ps is negative"
fi
if ! echo "$total" | grep -Eq "$number"; then
  fail "total negative slack unreadable in results.txt ('$total')"
elif awk -v slack="$total" 'BEGIN { exit !(slack < 0) }'; then
  fail "report total negative slack $total ps"
fi

# Count the failing endpoints, refusing any line of another form
if [ -r "$dir/failing.txt" ]; then
  counts=$(awk '
    $0 == "no path is found" { empty++; next }
    /^Endpoint .*, slack -?[0-9]+(\.[0-9]+)?(,|$)/ {
      split($0, field, ", slack ")
      split(field[2], value, ",")
      if (value[1] + 0 < 0) negative++
      listed++
      next
    }
    { unknown++ }
    END {
      if (NR == 0 || unknown > 0 || (empty > 0 && listed > 0)) print "unreadable", NR, unknown + 0
      else print negative + 0
    }' "$dir/failing.txt")
  case $counts in
    unreadable*)
      fail "failing.txt unreadable (lines and unknown lines: ${counts#unreadable })"
      ;;
    0)
      say "0 failing endpoints"
      ;;
    *)
      fail "$counts failing endpoints"
      ;;
  esac
else
  fail "no $dir/failing.txt"
fi

# Check that every named unit has its three sections
for unit in "$@"; do
  for section in "worst endpoints inside" "worst endpoints fed from it" "worst path inside"; do
    if ! grep -qxF "# $unit: $section" "$dir/units.txt" 2>/dev/null; then
      fail "units.txt has no section '$unit: $section'"
    fi
  done
done

if [ $status -eq 0 ]; then
  say "timing met"
else
  say "timing not met"
fi
exit $status
