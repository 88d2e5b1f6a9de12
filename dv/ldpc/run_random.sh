#!/usr/bin/env bash
# usage: dv/ldpc/run_random.sh <build-dir> <first-seed> <count> [lanes]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(realpath -m "$1")
first=$2
count=$3
lanes=${4:-64}
out="$build/random"
prefix=random
if [ "$lanes" != 64 ]; then
  prefix="random$lanes"
fi
mkdir -p "$out"

passed=0
failures=()
for ((seed = first; seed < first + count; seed++)); do
  case_file="$out/${prefix}_$seed.txt"
  vectors="$out/${prefix}_$seed-lanes$lanes.vectors"
  log="$out/${prefix}_$seed.log"
  start=$SECONDS

  # the test entry counts only when every step ran and the testbench reported no failure
  if python3 "$root/dv/ldpc/model/gen_random.py" --seed "$seed" --lanes "$lanes" --out "$case_file" >"$log" 2>&1 &&
    python3 "$root/dv/ldpc/model/gen_vectors.py" --case "$case_file" --out "$vectors" --lanes "$lanes" \
      --seed "$seed" >>"$log" 2>&1 &&
    bash "$root/dv/ldpc/run_top.sh" "$build" "$lanes" backpressure "$vectors" "$seed" >>"$log" 2>&1 &&
    grep -qE '^[0-9]+ passed, 0 failed$' "$log"; then
    status=pass
    passed=$((passed + 1))
  else
    status=FAIL
    failures+=("$seed")
  fi
  printf 'seed %-8s %-5s %4ss  %s\n' "$seed" "$status" $((SECONDS - start)) \
    "$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)"
done

for seed in "${failures[@]}"; do
  echo "---- seed $seed, lanes $lanes ($out/${prefix}_$seed.log) ----"
  grep -E 'ERROR|Error|error' "$out/${prefix}_$seed.log" | head -n 10
  tail -n 5 "$out/${prefix}_$seed.log"
done
echo "$passed passed, ${#failures[@]} failed"
((${#failures[@]} == 0))
