# checks of scripts/run_formal.sh and scripts/run_ldpc_formal.sh, sourced after build is set

passed=0
failed=0

# value of an sby option, optionally for one task
sby_option() {
  local file=$1 key=$2 task=${3:-}
  if [[ -n "$task" ]] && grep -qE "^$task: *$key " "$file"; then
    sed -nE "s/^$task: *$key +//p" "$file" | head -n 1
  else
    sed -nE "s/^$key +//p" "$file" | head -n 1
  fi
}

# check name, description, time limit in seconds, success pattern, command
check() {
  local name=$1 what=$2 limit=$3 pattern=$4
  shift 4
  local log="$build/$name.log"
  local status=0
  timeout "$limit" "$@" >"$log" 2>&1 || status=$?
  if [[ $status -eq 0 ]] && grep -qE "$pattern" "$log"; then
    echo "PASS $name ($what)"
    passed=$((passed + 1))
  else
    if [[ $status -eq 124 ]]; then
      what="$what, timed out after ${limit} s"
    fi
    echo "FAIL $name ($what, log $log)"
    failed=$((failed + 1))
  fi
}

# tally of the checks, failing if any failed
summary() {
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 ]]
}
