#!/usr/bin/env bash
# usage: run_top.sh <large|small> <build folder> <test list> <known failures> [--long]
set -u

build=$1
folder=$2
list=$3
known=$4
shift 4
extra=("$@")
limit=${JM_TEST_TIMEOUT:-3600}

results=$folder/results.txt
dumps=$folder/dumps
rm -rf "$dumps"
mkdir -p "$dumps" "$folder/logs"
: > "$results"

known_reason() {
  awk -v test="$1" -v build="$build" \
    '$1 == test && ($2 == build || $2 == "*") { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$known"
}

failed=0
while read -r test seed; do
  [[ -z "$test" || "$test" == \#* ]] && continue
  log=$folder/logs/$test.log
  timeout "$limit" "$folder/jm_top_tb" --test "$test" --seed "$seed" --out "$dumps" "${extra[@]}" > "$log" 2>&1
  code=$?
  line=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
  if [[ $code -eq 124 ]]; then
    line="FAIL $test build=$build seed=$seed wall-clock limit of $limit s"
  elif [[ -z "$line" ]]; then
    line="FAIL $test build=$build seed=$seed exit code $code without a result line"
  fi
  reason=$(known_reason "$test")
  if [[ "$line" == FAIL* && -n "$reason" ]]; then
    line="KNOWN $line ($reason)"
  elif [[ "$line" == FAIL* ]]; then
    failed=1
    grep -E 'ERROR|FATAL|AXI:' "$log" | head -8
  fi
  echo "$line" | tee -a "$results"
done < "$list"

# the exit code of the check itself, not that of tee
python_check() {
  ${PYTHON:-python3} "$@" | tee -a "$results"
  [[ ${PIPESTATUS[0]} -eq 0 ]] || failed=1
}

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

echo "top $build: $(grep -c '^PASS' "$results") passed, $(grep -c '^FAIL' "$results") failed, $(grep -c '^KNOWN' "$results") known failures"
exit $failed
