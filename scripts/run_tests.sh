#!/usr/bin/env bash
# runs every entry of dv/tests.list; entries named in dv/known_failures.txt may fail without failing the run
set -uo pipefail
build=$(realpath -m "${1:-build}")
mkdir -p "$build/logs"
export SOP_BUILD=$build

passed=0
failed=0
known=0
failures=()
while IFS='|' read -r name command; do
  name=$(echo "$name" | xargs)
  [[ -z "$name" || "$name" == \#* ]] && continue
  log="$build/logs/$name.log"
  start=$SECONDS
  if bash -c "$command" </dev/null >"$log" 2>&1; then
    status=pass
  else
    status=FAIL
  fi
  summary=$(grep -E '^[A-Za-z_]*:? ?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  figures=$(grep -E '^(latency: [0-9]+ cycles|throughput: [0-9]+ cycles for)' "$log" | tr '\n' ' ')
  if [[ $status == FAIL ]] && grep -qx "$name" dv/known_failures.txt 2>/dev/null; then
    status="known issue"
    known=$((known + 1))
  elif [[ $status == FAIL ]]; then
    failed=$((failed + 1))
    failures+=("$name")
  else
    passed=$((passed + 1))
  fi
  printf '%-28s %-12s %4ds  %s %s\n' "$name" "$status" $((SECONDS - start)) "$summary" "$figures"
done < dv/tests.list

if ((${#failures[@]})); then
  for name in "${failures[@]}"; do
    echo "---- tail of $name ----"
    tail -n 20 "$build/logs/$name.log"
  done
fi
echo "known issues that failed as listed: $known"
echo "$passed passed, $failed failed"
((failed == 0))
