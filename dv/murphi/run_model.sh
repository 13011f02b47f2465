#!/bin/sh
# usage: run_model.sh MODEL.m OUTDIR NAME EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or the name of the property whose failure is expected.
set -u

model=$1
outdir=$2
name=$3
expect=$4
shift 4

: "${RUMUR:=rumur}"
: "${MODEL_CC:=cc}"
: "${MODEL_TIMEOUT:=300}"
: "${MODEL_THREADS:=0}"

mkdir -p "$outdir" || exit 1
source_file=$outdir/$name.m
log=$outdir/$name.log
cp "$model" "$source_file" || exit 1

# constant overrides
for setting in "$@"; do
  constant=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $constant: [^;]*;" "$source_file"; then
    echo "FAIL $name: no constant $constant in $model" >&2
    exit 1
  fi
  sed -i "s/^  $constant: [^;]*;/  $constant: $value;/" "$source_file" || exit 1
done

"$RUMUR" --deadlock-detection stuck --threads "$MODEL_THREADS" --output "$outdir/$name.c" "$source_file" > "$outdir/$name.rumur.log" 2>&1 || {
  cat "$outdir/$name.rumur.log" >&2
  echo "FAIL $name: rumur could not translate the model" >&2
  exit 1
}
"$MODEL_CC" -O2 -mcx16 -o "$outdir/$name" "$outdir/$name.c" -lpthread || {
  echo "FAIL $name: the verifier did not compile" >&2
  exit 1
}

start=$(date +%s)
timeout "$MODEL_TIMEOUT" "$outdir/$name" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

if [ "$status" -eq 124 ]; then
  echo "FAIL $name: verifier ran past $MODEL_TIMEOUT s" >&2
  exit 1
fi

if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$states" ]; then
    echo "PASS $name: $states states, $seconds s"
    exit 0
  fi
  grep -A 3 'error trace for' "$log" >&2
  echo "FAIL $name: see $log" >&2
  exit 1
fi

# a counterexample replay passes only when the named property fails
if [ "$status" -eq 1 ] && grep -q "\"$expect\" failed" "$log"; then
  echo "PASS $name: counterexample found for \"$expect\" after $states states"
  exit 0
fi
grep -A 3 'error trace for' "$log" >&2
echo "FAIL $name: expected \"$expect\" to fail, see $log" >&2
exit 1
