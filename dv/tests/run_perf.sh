#!/usr/bin/env bash
# usage: run_perf.sh <build folder> <test list> <build>...
set -u

folder=$1
list=$2
shift 2

report=$folder/perf/report.txt
breakdown=$folder/perf/breakdown.txt
mkdir -p "$folder/perf"
: > "$report"
: > "$breakdown"

for build in "$@"; do
  binary=$folder/top-$build/jm_top_tb
  while read -r test seed only; do
    [[ -z "$test" || "$test" == \#* ]] && continue
    [[ -n "$only" && "$only" != "$build" ]] && continue
    log=$folder/perf/$test-$build.log
    if [[ ! -x "$binary" ]]; then
      echo "PERF $build $test NOT_MEASURED - the $build testbench was not built" >> "$report"
      continue
    fi
    "$binary" --test "$test" --seed "$seed" --out "$folder/perf" > "$log" 2>&1
    grep '^PERF ' "$log" >> "$report"
    grep '^BREAKDOWN ' "$log" >> "$breakdown"
    result=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
    if [[ "$result" != PASS* ]]; then
      echo "PERF $build $test NOT_MEASURED - the test failed, see $log" >> "$report"
    fi
  done < "$list"
done

printf '%-6s %-20s %-13s %-12s %s\n' build name state figure reason
while read -r _ build name state figure reason; do
  printf '%-6s %-20s %-13s %-12s %s\n' "$build" "$name" "$state" "$figure" "$reason"
done < "$report"

# every run from memory must come with its breakdown
echo
echo "busy cycles by cause, runs from memory:"
unexplained=()
while read -r _ build name state _; do
  [[ "$name" == *_memory || "$name" == *_streamed ]] || continue
  echo "  $build $name"
  if ! grep -q "^BREAKDOWN $build $name " "$breakdown"; then
    echo "    missing, the run printed no breakdown"
    unexplained+=("$build $name")
    continue
  fi
  grep "^BREAKDOWN $build $name " "$breakdown" | cut -d' ' -f4- | sed 's/^/    /'
done < "$report"

echo
echo "misses:"
missed=0
while read -r _ build name state figure reason; do
  [[ "$state" == MET ]] && continue
  missed=1
  echo "  $build $name $state: $reason"
done < "$report"
for run in "${unexplained[@]}"; do
  missed=1
  echo "  $run: no breakdown of its busy cycles"
done
[[ $missed -eq 0 ]] && echo "  none"
[[ -s "$report" ]] || { echo "no results"; exit 1; }
exit $missed
