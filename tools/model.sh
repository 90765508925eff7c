#!/bin/sh
# usage: tools/model.sh BUILD_DIR TIME_LIMIT_SECONDS
set -u
build=$1
limit=$2
models=$(cd "$(dirname "$0")/../dv/protocol" && pwd)
mkdir -p "$build"
status=0

# the taint variant keeps one MB column and no refresh band, whose rules only remove candidates;
# each variant drops the covers of the other, because rumur fails on a cover that is not hit
sed -e 's/^  COLUMNS: 2;/  COLUMNS: 1;/' -e 's/^  MBS: 8;/  MBS: 4;/' \
    -e 's/^  BAND_WIDTH: 1;/  BAND_WIDTH: 0;/' -e 's/^  WATCH_TAINT: false;/  WATCH_TAINT: true;/' \
    -e '/cover "converge: /d' "$models/recovery_messages.m" > "$build/messages_taint.m"
sed -e '/cover "taint: /d' "$models/recovery_messages.m" > "$build/messages_converge.m"
cp "$models/recovery_cycles.m" "$build/cycles.m"
if [ "$(grep -c -E '^  (COLUMNS: 1|MBS: 4|BAND_WIDTH: 0|WATCH_TAINT: true);' "$build/messages_taint.m")" != 4 ]; then
  echo "model: taint variant not derived"
  exit 1
fi

run() {
  name=$1
  log="$build/$name.log"
  if ! rumur --threads 2 --output "$build/$name.c" "$build/$name.m" > "$build/$name.rumur.log" 2>&1 \
    || ! cc -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c" -latomic > "$build/$name.cc.log" 2>&1; then
    echo "model: $name FAILED to build"
    status=1
    return
  fi
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log")
  if [ $code -eq 124 ]; then
    echo "model: $name FAILED, time limit of $limit s reached"
    status=1
  elif [ $code -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "model: $name FAILED, see $log"
    grep -A 2 'error trace for' "$log" | tail -n 1
    grep 'not hit' "$log" | sort -u
    status=1
  else
    echo "model: $name passed, $states states in $seconds s"
  fi
}

run messages_taint
run messages_converge
run cycles
exit $status
