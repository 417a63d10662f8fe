#!/usr/bin/env bash
# Test list runner

set -uo pipefail

list=${1:-dv/testlist.txt}
only_kind=${2:-}
log_dir=build/tests
mkdir -p "$log_dir"

passed=0
failed=0
known_failed=0
failures=()
known_failures=()
xpasses=()

if [[ ! -r $list ]]; then
  echo "cannot read test list $list" >&2
  exit 1
fi

while read -r name kind target expect extra; do
  # Skip comments and blank lines
  [[ -z ${name:-} || $name == \#* ]] && continue

  if [[ -z ${target:-} || ( $expect != pass && $expect != known-fail ) || -n ${extra:-} ]]; then
    echo "FAIL $name: malformed line in $list"
    failed=$((failed + 1))
    failures+=("$name")
    continue
  fi

  # Take only the tests of one kind when asked
  [[ -n $only_kind && $kind != "$only_kind" ]] && continue

  # Run a script by path, anything else as a make target
  log=$log_dir/$name.log
  echo "RUN  $name ($kind)"
  start=$SECONDS
  if [[ $target == */* ]]; then
    command=("$target")
  else
    command=(make --no-print-directory "$target")
  fi
  "${command[@]}" < /dev/null > "$log" 2>&1
  status=$?
  time=$((SECONDS - start))

  if [[ $status -eq 0 && $expect == pass ]]; then
    echo "PASS $name (${time} s)"
    passed=$((passed + 1))
  elif [[ $status -eq 0 ]]; then
    echo "XPASS $name (${time} s): listed as known-fail"
    passed=$((passed + 1))
    xpasses+=("$name")
  elif [[ $expect == known-fail ]]; then
    echo "KNOWN-FAIL $name (${time} s), log in $log"
    known_failed=$((known_failed + 1))
    known_failures+=("$name")
  else
    echo "FAIL $name (${time} s), last lines of $log:"
    tail -n 20 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
    failures+=("$name")
  fi
done < "$list"

# Summarize
echo
[[ ${#xpasses[@]} -gt 0 ]] && echo "xpass: ${xpasses[*]}"
[[ ${#failures[@]} -gt 0 ]] && echo "failed: ${failures[*]}"
echo "known-fail: $known_failed${known_failures[*]:+ (${known_failures[*]})}"
echo "$passed passed, $failed failed"

if [[ $((passed + failed + known_failed)) -eq 0 ]]; then
  echo "no tests${only_kind:+ of kind $only_kind} in $list" >&2
  exit 1
fi
[[ $failed -eq 0 ]]
