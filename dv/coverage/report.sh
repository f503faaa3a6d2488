#!/bin/bash
# Coverage merge and report

set -uo pipefail
cd "$(dirname "$0")/../.."

dir=${1:?usage: report.sh COVERAGE_DIR LIMIT RUN...}
limit=${2:?usage: report.sh COVERAGE_DIR LIMIT RUN...}
shift 2
runs=("$@")
merge=${VL_COVERAGE:-verilator_coverage}
lcov=${LCOV:-lcov}
report=$dir/report.txt
work=$dir/merge
excluded=dv/coverage/exclusions.txt

fail() {
  echo "[coverage] $1" >&2
  exit 1
}

# Units and the RTL files of each
units=(
  "ingress, pipeline, QoS|rtl/slice/kl_ingress.v rtl/slice/kl_pipe*.v rtl/slice/kl_qos.v"
  "tag array|rtl/slice/kl_tag.v rtl/slice/kl_tag_bank.v"
  "data array|rtl/slice/kl_data.v rtl/slice/kl_data_mrg.v rtl/slice/kl_atom.v"
  "trackers|rtl/slice/kl_trk.v rtl/slice/kl_trk_*.v"
  "bandwidth regulator|rtl/slice/kl_mbw.v"
  "snoop engine|rtl/slice/kl_snp.v"
  "replacement|rtl/slice/kl_repl*.v"
  "eviction buffer, AXI master|rtl/slice/kl_evb.v rtl/slice/kl_axim.v"
  "data out|rtl/slice/kl_dout.v"
  "stash|rtl/top/kl_stash*.v rtl/slice/kl_stq.v"
  "maintenance, scrub|rtl/top/kl_mnt.v rtl/slice/kl_mnt_walk.v rtl/slice/kl_aux_arb.v rtl/slice/kl_scrub.v"
  "fabric, hash|rtl/top/kl_fab*.v rtl/top/kl_hash.v"
  "registers|rtl/top/kl_regs.v rtl/slice/kl_sregs.v"
  "slice, top|rtl/slice/kl_slice.v rtl/top/kl_llc.v"
  "library|rtl/lib/kl_lib_*.v rtl/include/*.vh"
)

command -v "$merge" >/dev/null || fail "$merge not found"
command -v "$lcov" >/dev/null || fail "$lcov not found"
[ ${#runs[@]} -gt 0 ] || fail "no runs given"
rm -rf "$work"
mkdir -p "$work"

# Collect the data of every run, which must all be there. Each testbench
# reaches the RTL through its own relative path, so every source is named
# from the project root first. A line or branch point is then keyed by its
# module, file, line and column alone, without the parameter set in the
# page name or the instance path, so that the merge joins the points of
# one source construct from every build and instance.
data=()
mkdir -p "$work/runs"
for run in "${runs[@]}"; do
  [ -s "$dir/run/$run/coverage.dat" ] || fail "no coverage data from $run"
  sed -E -e 's#\x01f\x02[^\x01]*/(rtl/[^/\x01]+/)#\x01f\x02\1#g' \
    -e '/\x01t\x02(line|branch)\x01/ {
          s#(\x01page\x02v_[a-z]+/([^_\x01]|_[^_\x01])*)__[^\x01]*#\1#
          s#\x01h\x02[^\x01\x27]*#\x01h\x02rtl#
        }' "$dir/run/$run/coverage.dat" \
    > "$work/runs/$run.dat" || fail "data of $run could not be read"
  data+=("$work/runs/$run.dat")
done
echo "[coverage] merging ${#data[@]} runs"

# Merge, then write lines of the line and branch points and the branch
# points alone, which leaves the cover points of the testbenches out
"$merge" --write "$work/merged.dat" "${data[@]}" > "$work/merge.log" 2>&1 \
  || fail "merge failed, see $work/merge.log"
grep -av $'\001t\002\\(covergroup\\|user\\)\001' "$work/merged.dat" > "$work/rtl.dat" \
  || fail "no line or branch points in the merged data"
"$merge" --write-info "$work/lines.raw" "$work/rtl.dat" >> "$work/merge.log" 2>&1 \
  || fail "line data could not be written, see $work/merge.log"
"$merge" --filter-type branch --write-info "$work/branches.raw" "$work/rtl.dat" \
  >> "$work/merge.log" 2>&1 || fail "branch data could not be written, see $work/merge.log"

# Leave out the excluded files, each of which must give its reason
removed=()
while IFS=$'\t' read -r file reason; do
  case "$file" in ""|"#"*) continue ;; esac
  [ -n "$reason" ] || fail "exclusion of $file has no reason in $excluded"
  [ -f "$file" ] || fail "excluded file $file does not exist"
  removed+=("$file")
done < "$excluded"

# Check that only the RTL is in the data
for kind in lines branches; do
  if [ ${#removed[@]} -gt 0 ]; then
    "$lcov" --remove "$work/$kind.raw" "${removed[@]}" -o "$work/$kind.info" --branch-coverage \
      --ignore-errors unused,empty > "$work/remove.log" 2>&1 \
      || fail "excluded files could not be removed from the $kind data, see $work/remove.log"
  else
    cp "$work/$kind.raw" "$work/$kind.info"
  fi
  if grep '^SF:' "$work/$kind.info" | grep -vq '^SF:rtl/'; then
    grep '^SF:' "$work/$kind.info" | grep -v '^SF:rtl/' | head -n 5 >&2
    fail "$kind data holds sources outside rtl/, which the exclusion file should leave out"
  fi
done

# Read lines or branches, hit and found, from a summary. A summary without
# any of them gives zero of zero, and any other line fails.
summary_field() {
  local info=$1 field=$2 text
  text=$("$lcov" --summary "$info" --branch-coverage 2>&1) || { echo "$text" > "$work/lcov.err"; return 1; }
  if grep -Eq "^ *$field\\.+: no data found$" <<< "$text"; then
    echo "0 0"
    return 0
  fi
  sed -nE "s/^ *$field\\.+: [0-9.]+% \\(([0-9]+) of ([0-9]+) ${field%s}s?\\)$/\\1 \\2/p" <<< "$text" | grep . \
    || { echo "$text" > "$work/lcov.err"; return 1; }
}

percent() {
  awk -v hit="$1" -v all="$2" 'BEGIN { if (all == 0) print "-"; else printf "%.1f", 100 * hit / all }'
}

# Figures per unit and in total
{
  printf "%-28s %20s %20s\n" "Unit" "Lines" "Branches"
  for entry in "${units[@]}"; do
    name=${entry%%|*}
    read -r -a patterns <<< "${entry#*|}"
    info=$work/unit.info
    binfo=$work/unit-branches.info
    if ! "$lcov" --extract "$work/lines.info" "${patterns[@]}" -o "$info" --branch-coverage \
      --ignore-errors unused > /dev/null 2>&1; then
      printf "%-28s %20s\n" "$name" "no data"
      continue
    fi
    "$lcov" --extract "$work/branches.info" "${patterns[@]}" -o "$binfo" --branch-coverage \
      --ignore-errors empty,unused > /dev/null 2>&1 || fail "no branch data for unit '$name'"
    figures=$(summary_field "$info" lines) \
      || fail "line summary of unit '$name' could not be read, see $work/lcov.err"
    read -r line_hit line_all <<< "$figures"
    branch=$(summary_field "$binfo" branches) \
      || fail "branch summary of unit '$name' could not be read, see $work/lcov.err"
    read -r branch_hit branch_all <<< "$branch"
    printf "%-28s %8s/%-6s %5s%% %8s/%-6s %5s%%\n" "$name" "$line_hit" "$line_all" \
      "$(percent "$line_hit" "$line_all")" "$branch_hit" "$branch_all" \
      "$(percent "$branch_hit" "$branch_all")"
  done
} > "$report"

total=$(summary_field "$work/lines.info" lines) \
  || fail "total line summary could not be read, see $work/lcov.err"
read -r line_hit line_all <<< "$total"
total=$(summary_field "$work/branches.info" branches) \
  || fail "total branch summary could not be read, see $work/lcov.err"
read -r branch_hit branch_all <<< "$total"
line_pct=$(percent "$line_hit" "$line_all")
branch_pct=$(percent "$branch_hit" "$branch_all")
printf "%-28s %8s/%-6s %5s%% %8s/%-6s %5s%%\n" "total" "$line_hit" "$line_all" "$line_pct" \
  "$branch_hit" "$branch_all" "$branch_pct" >> "$report"
sed 's/^/[coverage] /' "$report"

# Files with data that no unit names, which the unit table would leave out
unlisted=0
while read -r file; do
  listed=0
  for entry in "${units[@]}"; do
    for pattern in ${entry#*|}; do
      [[ $file == $pattern ]] && listed=1
    done
  done
  if [ $listed -eq 0 ]; then
    echo "no unit names $file" | tee -a "$report" | sed 's/^/[coverage] /'
    unlisted=$((unlisted + 1))
  fi
done < <(sed -n 's/^SF://p' "$work/lines.info")

# Files of the RTL that no build holds, which the totals would leave out.
# A file of continuous assignments alone has no coverage points.
missing=0
for file in rtl/slice/*.v rtl/top/*.v rtl/lib/kl_lib_*.v; do
  sed 's#//.*##' "$file" | grep -Eq '\b(always|initial)\b' || continue
  if ! grep -qx "SF:$file" "$work/lines.info"; then
    echo "no data for $file" >> "$report"
    echo "[coverage] no data for $file"
    missing=$((missing + 1))
  fi
done

# User cover points from the merged data: every covergroup bin and every
# cover property of the testbenches, with its hits over all runs. A bin
# counts under its source file and covergroup, so the builds of one
# testbench at different sizes add up. The file is named after its ".."
# steps are resolved, because a checker is reached through the file list of
# each testbench that binds it.
awk -v user="$work/points.txt" '
  /^#/ || /^$/ { next }
  !/^C \047[^\047]*\047 [0-9]+$/ { print "unparsed line " FNR ": " $0; bad = 1; next }
  {
    count = $NF
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, part, "\001")
    delete field
    for (i = 2; i <= n; i++) {
      at = index(part[i], "\002")
      if (at == 0) { print "unparsed field in line " FNR ": " part[i]; bad = 1; next }
      field[substr(part[i], 1, at - 1)] = substr(part[i], at + 1)
    }
    if (field["t"] == "covergroup") {
      name = field["h"]
      sub(/^__vlAnonCG_/, "", name)
      kind = ("bin_type" in field) ? field["bin_type"] : "bin"
    } else if (field["t"] == "user") {
      name = "cover property at line " field["l"] " of " field["h"]
      kind = "bin"
    } else {
      next
    }
    file = field["f"]
    while (sub(/\/[^\/]+\/\.\.\//, "/", file)) continue
    sub(/^.*\/dv\//, "dv/", file)
    if (name == "" || file == "" || (kind != "bin" && kind != "ignore" && kind != "illegal")) {
      print "unparsed cover point in line " FNR ": " key
      bad = 1
      next
    }
    id = file " " name
    if (!(id in hits)) { order[++points] = id; type[id] = kind }
    hits[id] += count
  }
  END {
    for (i = 1; i <= points; i++) print type[order[i]] "\t" hits[order[i]] "\t" order[i] > user
    exit bad
  }' "$work/merged.dat" > "$work/points.err" \
  || { cat "$work/points.err" >&2; fail "cover points could not be read from the merged data"; }
[ -s "$work/points.txt" ] || fail "the merged data holds no cover points"

{
  echo "Cover points over ${#runs[@]} runs"
  while IFS=$'\t' read -r kind count id; do
    case "$kind" in
      bin)
        if [ "$count" -gt 0 ]; then
          printf "  %10s  %s\n" "$count" "$id"
        else
          printf "  %10s  %s\n" "NOT HIT" "$id"
        fi
        ;;
      ignore) printf "  %10s  %s (ignored bin)\n" "$count" "$id" ;;
      illegal) printf "  %10s  %s (illegal bin)\n" "$count" "$id" ;;
    esac
  done < "$work/points.txt"
} >> "$report"
unhit=$(awk -F'\t' '$1 == "bin" && $2 == 0' "$work/points.txt" | wc -l)
illegal=$(awk -F'\t' '$1 == "illegal" && $2 > 0' "$work/points.txt" | wc -l)
bins=$(awk -F'\t' '$1 == "bin"' "$work/points.txt" | wc -l)
sed -n '/^Cover points over/,$p' "$report" | sed 's/^/[coverage] /'

# Gate on the totals
status=0
for pair in "lines $line_hit $line_all" "branches $branch_hit $branch_all"; do
  read -r kind hit all <<< "$pair"
  if [ "$all" -eq 0 ] || [ $((hit * 100)) -lt $((all * limit)) ]; then
    echo "[coverage] FAIL: $kind at $(percent "$hit" "$all")%, below $limit%"
    status=1
  else
    echo "[coverage] $kind at $(percent "$hit" "$all")%, at least $limit%"
  fi
done
if [ "$unhit" -gt 0 ]; then
  echo "[coverage] FAIL: $unhit of $bins cover points were never hit"
  status=1
else
  echo "[coverage] all $bins cover points hit"
fi
if [ "$illegal" -gt 0 ]; then
  echo "[coverage] FAIL: $illegal illegal bins were hit"
  status=1
fi
if [ $unlisted -gt 0 ]; then
  echo "[coverage] FAIL: $unlisted RTL files belong to no unit of the report"
  status=1
fi
if [ $missing -gt 0 ]; then
  echo "[coverage] FAIL: $missing RTL files have no data, so the totals leave them out"
  status=1
fi
echo "[coverage] report in $report, line data in $work/lines.info"
exit $status
