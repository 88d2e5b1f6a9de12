#!/usr/bin/env bash
# usage: scripts/run_tests.sh <build-dir> [test list] [parallel entries]
# entries named in known_failures.txt beside the list may fail without failing the run
set -uo pipefail
build=$(realpath -m "${1:-build}")
list=${2:-dv/tests.list}
jobs=${3:-1}
known_list="$(dirname "$list")/known_failures.txt"
mkdir -p "$build/logs"
export SOP_BUILD=$build

names=()
while IFS='|' read -r name command; do
  name=$(echo "$name" | xargs)
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  log="$build/logs/$name.log"
  rm -f "$log.status"
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  (
    start=$SECONDS
    if bash -c "$command" </dev/null >"$log" 2>&1; then
      echo pass >"$log.status"
    else
      echo FAIL >"$log.status"
    fi
    echo $((SECONDS - start)) >>"$log.status"
  ) &
  ((jobs > 1)) || wait
done < "$list"
wait

passed=0
failed=0
known=0
failures=()
for name in "${names[@]}"; do
  log="$build/logs/$name.log"
  status=$(sed -n 1p "$log.status" 2>/dev/null)
  seconds=$(sed -n 2p "$log.status" 2>/dev/null)
  [[ -n "$status" ]] || status=FAIL
  summary=$(grep -E '^[A-Za-z_]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  figures=$(grep -E '^(latency: [0-9]+ cycles|throughput: [0-9]+ cycles for)' "$log" | tr '\n' ' ')
  if [[ $status == FAIL ]] && grep -qx "$name" "$known_list" 2>/dev/null; then
    status="known issue"
    known=$((known + 1))
  elif [[ $status == FAIL ]]; then
    failed=$((failed + 1))
    failures+=("$name")
  else
    passed=$((passed + 1))
  fi
  printf '%-28s %-12s %4ss  %s %s\n' "$name" "$status" "${seconds:-?}" "$summary" "$figures"
done

if ((${#failures[@]})); then
  for name in "${failures[@]}"; do
    echo "---- tail of $name ----"
    tail -n 20 "$build/logs/$name.log"
  done
fi
echo "known issues that failed as listed: $known"
echo "$passed passed, $failed failed"
((failed == 0))
