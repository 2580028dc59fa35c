#!/bin/sh
# Model check one configuration

set -u

name=$1
source=$2
expect=$3
options=$4
shift 4

build=${MODEL_BUILD_DIR:?MODEL_BUILD_DIR is not set}
rumur=${RUMUR:-rumur}
cc=${MODEL_CC:-gcc}
cflags=${MODEL_CFLAGS:--O2 -mcx16}
limit=${MODEL_TIME_LIMIT:-300}

model=$build/$name.m
log=$build/$name.log

# Apply the configuration edits to a copy of the model
mkdir -p "$build" || exit 1
cp "$source" "$model" || exit 1
for edit in "$@"; do
  cp "$model" "$model.before" || exit 1
  sed -i -e "$edit" "$model" || exit 1
  if cmp -s "$model.before" "$model"; then
    echo "model $name: FAIL, edit '$edit' changed nothing"
    exit 1
  fi
done
rm -f "$model.before"

# Generate and compile the verifier
echo "model $name: generating and compiling"
# shellcheck disable=SC2086
if ! "$rumur" --quiet $options --output "$build/$name.c" "$model"; then
  echo "model $name: FAIL, rumur could not generate the verifier"
  exit 1
fi
# shellcheck disable=SC2086
if ! "$cc" $cflags -o "$build/$name" "$build/$name.c" -lpthread; then
  echo "model $name: FAIL, the verifier did not compile"
  exit 1
fi

# Run it within the time limit
echo "model $name: checking"
timeout "$limit" "$build/$name" > "$log" 2>&1
status=$?
summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')

if [ $status -eq 124 ]; then
  echo "model $name: FAIL, no result within $limit s"
  exit 1
fi

# Judge the result against the expected outcome
if [ "$expect" = "pass" ]; then
  if [ $status -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$summary" ]; then
    echo "model $name: PASS, $summary"
    exit 0
  fi
  echo "model $name: FAIL, exit status $status, see $log"
  grep -A 2 -E 'error trace for the error|violated' "$log" | head -n 3
  exit 1
fi

if [ $status -ne 0 ] && grep -qF "$expect" "$log"; then
  echo "model $name: PASS, counterexample reproduced ($expect), trace in $log"
  exit 0
fi
echo "model $name: FAIL, expected the counterexample '$expect', exit status $status"
grep -A 2 -E 'error trace for the error|violated' "$log" | head -n 3
exit 1
