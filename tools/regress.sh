#!/usr/bin/env bash
# =============================================================================
# regress.sh : run simulator tests from list files
# =============================================================================
# Each list line: NAME FILELIST TOP SEED [OPTIONS...]; '#' starts a comment.
# A test passes only when the simulator exits 0 and the log holds TEST PASSED.
# A failing test named in $KNOWN is reported as a known failure, not a failure.
# JOBS tests run at once (default: the number of cores).
# An option @random-init=N:MODULE starts MODULE from a random two-state value
# drawn with seed N instead of X.
# SIM_CACHE names a folder where poppy keeps compiled designs between runs, and
# SIM_THREADS caps its simulation and build threads per run.
# STOP_ON_FAIL=1 launches no further test once one has failed; the tests
# already running finish, and the tests never started are not counted.
set -u
build=${BUILD:-build/test}
sim_options=()
[ -n "${SIM_CACHE:-}" ] && sim_options+=(--cache "$SIM_CACHE")
[ -n "${SIM_THREADS:-}" ] && sim_options+=(--threads "$SIM_THREADS" --build-threads "$SIM_THREADS")
timeout_s=${TEST_TIMEOUT:-900}
filter=${TESTS:-}
known_file=${KNOWN:-}
jobs=${JOBS:-$(nproc)}
stop_on_fail=${STOP_ON_FAIL:-0}
stopped=0
mkdir -p "$build"

# True once a launched test has a failing result
any_failed() {
  local name
  for name in "${names[@]}"; do
    grep -qs '^FAIL' "$build/$name.result" && return 0
  done
  return 1
}

# One test: prints a result line into its own file
run_one() {
  local name=$1 flist=$2 top=$3 seed=$4
  shift 4
  local log="$build/$name.log"
  local start rc secs arg
  local options=()
  for arg in "$@"; do
    case "$arg" in
      @random-init=*)
        arg=${arg#@random-init=}
        options+=("--two-state=random:${arg%%:*}" "--two-state-module" "${arg#*:}")
        ;;
      *) options+=("$arg") ;;
    esac
  done
  start=$(date +%s)
  timeout "$timeout_s" poppy sim "${sim_options[@]}" -f "$flist" --top "$top" --seed "$seed" "${options[@]}" >"$log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    echo "PASS $name (${secs}s)" >"$build/$name.result"
  else
    echo "FAIL $name rc=$rc (${secs}s) log=$log" >"$build/$name.result"
  fi
}

names=()
missing=0
for list in "$@"; do
  if [ ! -f "$list" ]; then
    echo "FAIL missing list $list"
    missing=$((missing + 1))
    continue
  fi
  [ $stopped -eq 1 ] && break
  while read -r name flist top seed rest; do
    case "$name" in ""|\#*) continue ;; esac
    if [ -n "$filter" ] && ! [[ "$name" =~ $filter ]]; then continue; fi
    if [ "$stop_on_fail" = 1 ] && [ ${#names[@]} -gt 0 ] && any_failed; then
      stopped=1
      break
    fi
    rm -f "$build/$name.result"
    # shellcheck disable=SC2086
    run_one "$name" "$flist" "$top" "$seed" $rest &
    names+=("$name")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
  done < "$list"
done
wait

pass=0
fail=$missing
known=0
for name in "${names[@]}"; do
  line=$(cat "$build/$name.result" 2>/dev/null || echo "FAIL $name (no result)")
  case "$line" in
    PASS*)
      pass=$((pass + 1))
      echo "$line"
      ;;
    *)
      if [ -n "$known_file" ] && [ -f "$known_file" ] && grep -qE "^$name([[:space:]]|$)" "$known_file"; then
        known=$((known + 1))
        echo "KNOWN-${line}"
      else
        fail=$((fail + 1))
        echo "$line"
        grep -m 5 -iE "error|fatal" "$build/$name.log" 2>/dev/null | sed 's/^/    /'
      fi
      ;;
  esac
done

if [ ${#names[@]} -eq 0 ]; then
  echo "FAIL no test was run"
  fail=$((fail + 1))
fi
[ $known -gt 0 ] && echo "$known known failures (doc/known_issues.rst)"
[ $stopped -eq 1 ] && echo "stopped after the first failure"
echo "${pass} passed, ${fail} failed"
[ $fail -eq 0 ]
