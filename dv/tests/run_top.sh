#!/usr/bin/env bash
# usage: run_top.sh test <large|small> <build folder> <known failures> <test> <seed> [--long]
#        run_top.sh summary <large|small> <build folder> <test list>
set -u

mode=$1
build=$2
folder=$3
dumps=$folder/dumps
limit=${JM_TEST_TIMEOUT:-3600}

known_reason() {
  awk -v test="$1" -v build="$build" \
    '$1 == test && ($2 == build || $2 == "*") { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$2"
}

run_test() {
  local known=$1 test=$2 seed=$3
  shift 3
  local log=$folder/logs/$test.log
  mkdir -p "$folder/logs" "$folder/results" "$folder/coverage" "$dumps"

  # the run's CPU time goes to the end of its log, where the summary adds it up
  local TIMEFORMAT="cpu $test %R s wall %U s user %S s system"
  { time timeout "$limit" "$folder/jm_top_tb" --test "$test" --seed "$seed" --out "$dumps" \
    --coverage "$folder/coverage/$test.dat" "$@" > "$log" 2>&1; } 2>> "$log"
  local code=$?
  local line
  line=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
  if [[ $code -eq 124 ]]; then
    line="FAIL $test build=$build seed=$seed wall-clock limit of $limit s"
  elif [[ -z "$line" ]]; then
    line="FAIL $test build=$build seed=$seed exit code $code without a result line"
  fi

  local reason
  reason=$(known_reason "$test" "$known")
  if [[ "$line" == FAIL* && -n "$reason" ]]; then
    line="KNOWN $line ($reason)"
  elif [[ "$line" == FAIL* ]]; then
    grep -E 'ERROR|FATAL|AXI:' "$log" | head -8
  fi
  echo "$line" | tee "$folder/results/$test.txt"
}

# the exit code of the check itself, not that of tee
python_check() {
  ${PYTHON:-python3} "$@" | tee -a "$folder/results.txt"
  [[ ${PIPESTATUS[0]} -eq 0 ]] || failed=1
}

summary() {
  local list=$1
  local results=$folder/results.txt
  failed=0
  : > "$results"

  # every listed test must have left a result
  while read -r test seed; do
    [[ -z "$test" || "$test" == \#* ]] && continue
    if [[ -s "$folder/results/$test.txt" ]]; then
      cat "$folder/results/$test.txt" >> "$results"
    else
      echo "FAIL $test build=$build seed=$seed no result" | tee -a "$results"
    fi
  done < "$list"
  grep -q '^FAIL' "$results" && failed=1

  if compgen -G "$dumps/*.meta" > /dev/null; then
    python_check dv/py/gemm_check.py "$dumps"
  fi
  if grep -q '^gemm_fp_' "$list"; then
    python_check dv/py/fp_round_check.py "$dumps"
  fi
  if compgen -G "$dumps/*.cvt" > /dev/null || compgen -G "$dumps/*.smx" > /dev/null ||
    compgen -G "$dumps/*.red" > /dev/null; then
    python_check dv/py/cvt_check.py "$dumps"
  fi

  # the five longest runs of the list by CPU time, and the total
  local times=$folder/times.txt
  awk '$1 !~ /^#/ && NF { print $1 }' "$list" | while read -r test; do
    grep -h '^cpu ' "$folder/logs/$test.log" 2>/dev/null | tail -n 1
  done | awk '{ print $2, $6 + $9 }' | sort -k2,2nr > "$times"
  head -n 5 "$times" | awk '{ printf "top %s: %.0f CPU s\n", $1, $2 }'
  awk -v build="$build" '{ cpu += $2 } END { printf "top %s: %d runs took %.0f CPU s\n", build, NR, cpu }' "$times"
  echo "top $build: $(grep -c '^PASS' "$results") passed, $(grep -c '^FAIL' "$results") failed, $(grep -c '^KNOWN' "$results") known failures"
  exit $failed
}

case $mode in
  test) shift 3; run_test "$@" ;;
  summary) summary "$4" ;;
  *) echo "run_top.sh: unknown mode $mode" >&2; exit 2 ;;
esac
