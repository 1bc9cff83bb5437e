#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs one test in a copy of the design
# ============================================================================

set -u
dir=$1
limit=$2
pass_word=$3
fail_pattern=$4
build_command=$5
test_command=$6
equivalence=${7:-}

cd "$dir" || exit 1
[ -f result ] && exit 0
start=$(date +%s)

# Build check
if ! eval "$build_command" > build.log 2>&1; then
  echo "build-error $(($(date +%s) - start))" > result
  exit 0
fi

# Test run
# The log is cut at 20 MB, because a mutant can print an error every cycle.
set -o pipefail
timeout --kill-after=10 "$limit" bash -c "$test_command" 2>&1 | head -c 20000000 > test.log
status=$?
seconds=$(($(date +%s) - start))

# A kill needs a failed run whose log holds the simulator's report of an
# error or a fatal, from the testbench, an assertion or the cycle watchdog. A
# crash, a run cut by the time limit or one that ends without its pass word
# is no kill.
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  state=timeout
elif [ $status -eq 0 ] && { [ -z "$pass_word" ] || grep -q "$pass_word" test.log; }; then
  state=pass
elif [ $status -ne 0 ] && grep -Eq "$fail_pattern" test.log; then
  state=fail
else
  state=no-verdict
fi

# Equivalence proof of a survivor, by eqy or by a Yosys equivalence script
if [ $state = pass ] && [ -n "$equivalence" ]; then
  case "$equivalence" in
    *.eqy) eqy -f -d eqy "$equivalence" > eqy.log 2>&1 ;;
    *.ys) yosys -q -l eqy.log -s "$equivalence" > /dev/null 2>&1 ;;
    *) false ;;
  esac && state=equivalent
  seconds=$(($(date +%s) - start))
fi
echo "$state $seconds" > result
