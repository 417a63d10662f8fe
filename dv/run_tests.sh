#!/usr/bin/env bash
# Test list runner

set -uo pipefail

list=${1:-dv/testlist.txt}
only_kind=${2:-}
jobs=${TEST_JOBS:-1}
log_dir=build/tests
result_dir=$log_dir/results${only_kind:+-$only_kind}
mkdir -p "$log_dir"
rm -rf "$result_dir"
mkdir -p "$result_dir"

if [[ ! -r $list ]]; then
  echo "cannot read test list $list" >&2
  exit 1
fi
if [[ ! $jobs =~ ^[1-9][0-9]*$ ]]; then
  echo "TEST_JOBS must be a positive count, not '$jobs'" >&2
  exit 1
fi

# Run one test and leave its outcome in the result folder
run_test() {
  local name=$1 kind=$2 target=$3 expect=$4
  local log=$log_dir/$name.log
  local start=$SECONDS
  local command status time outcome cpu
  if [[ $target == */* ]]; then
    command=("$target")
  else
    command=(make --no-print-directory "$target")
  fi
  echo "RUN  $name ($kind)"
  /usr/bin/time -f '%e %U %S' -o "$result_dir/$name.time" "${command[@]}" < /dev/null > "$log" 2>&1
  status=$?
  time=$((SECONDS - start))
  cpu=$(awk 'END { printf "%.0f", $2 + $3 }' "$result_dir/$name.time" 2> /dev/null)
  time="$time s, ${cpu:-?} CPU-s"

  if [[ $status -eq 0 && $expect == pass ]]; then
    outcome=pass
    echo "PASS $name (${time})"
  elif [[ $status -eq 0 ]]; then
    outcome=xpass
    echo "XPASS $name (${time}): listed as known-fail"
  elif [[ $expect == known-fail ]]; then
    outcome=known-fail
    echo "KNOWN-FAIL $name (${time}), log in $log"
  else
    outcome=fail
    { echo "FAIL $name (${time}), last lines of $log:"; tail -n 20 "$log" | sed 's/^/    /'; } | cat
  fi
  echo "$outcome" > "$result_dir/$name"
}

# Read the whole list first, so that an edit to it during the run cannot change the tests
mapfile -t entries < "$list"

# Start every test of the list, at most $jobs at a time
names=()
malformed=()
for entry in "${entries[@]}"; do
  read -r name kind target expect extra <<< "$entry"
  # Skip comments and blank lines
  [[ -z ${name:-} || $name == \#* ]] && continue

  if [[ -z ${target:-} || ( $expect != pass && $expect != known-fail ) || -n ${extra:-} ]]; then
    echo "FAIL $name: malformed line in $list"
    malformed+=("$name")
    continue
  fi

  # Take only the tests of one kind when asked
  [[ -n $only_kind && $kind != "$only_kind" ]] && continue

  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  names+=("$name")
  run_test "$name" "$kind" "$target" "$expect" &
done
wait

# Summarize in list order
passed=0
failed=${#malformed[@]}
known_failed=0
failures=("${malformed[@]}")
known_failures=()
xpasses=()
for name in "${names[@]}"; do
  outcome=$(cat "$result_dir/$name" 2> /dev/null || echo missing)
  case $outcome in
    pass) passed=$((passed + 1)) ;;
    xpass) passed=$((passed + 1)); xpasses+=("$name") ;;
    known-fail) known_failed=$((known_failed + 1)); known_failures+=("$name") ;;
    *) failed=$((failed + 1)); failures+=("$name") ;;
  esac
done

# Add up the time of every test
cpu_total=0
for name in "${names[@]}"; do
  if [[ -r $result_dir/$name.time ]]; then
    cpu_total=$(awk -v total="$cpu_total" 'END { printf "%.1f", total + $2 + $3 }' "$result_dir/$name.time")
  fi
done

echo
echo "CPU time of the tests: $(awk -v total="$cpu_total" 'BEGIN { printf "%.1f", total / 60 }') min"
[[ ${#xpasses[@]} -gt 0 ]] && echo "xpass: ${xpasses[*]}"
[[ ${#failures[@]} -gt 0 ]] && echo "failed: ${failures[*]}"
echo "known-fail: $known_failed${known_failures[*]:+ (${known_failures[*]})}"
echo "$passed passed, $failed failed"

if [[ $((passed + failed + known_failed)) -eq 0 ]]; then
  echo "no tests${only_kind:+ of kind $only_kind} in $list" >&2
  exit 1
fi
[[ $failed -eq 0 ]]
