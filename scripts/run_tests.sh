#!/usr/bin/env bash
# Run the unit testbenches and every top-level test in dv/tests/tests.txt
set -u
build=${1:-build}
log_dir=$build/logs
mkdir -p "$log_dir"
known=dv/tests/known_issues.txt
passed=0
failed=0
known_failed=0

# Judge one run by its closing line and exit code
judge() {
  local name=$1 log=$2 rc=$3
  local summary
  summary=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ "$rc" -eq 0 ] && [ -n "$summary" ] && echo "$summary" | grep -qE ' 0 failed'; then
    echo "PASS $name ($summary)"
    passed=$((passed + 1))
  elif [ -f "$known" ] && grep -qx "$name" "$known"; then
    echo "KNOWN $name (exit $rc, ${summary:-no summary line}), listed in $known"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name (exit $rc, ${summary:-no summary line}), log $log"
    tail -n 20 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
}

# Unit testbenches
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/Makefile" ] || { echo "FAIL unit_$unit (no Makefile)"; failed=$((failed + 1)); continue; }
  echo "unit: $unit"
  log=$log_dir/unit_$unit.log
  timeout 1200 make -s -C "$dir" run BUILD="$(realpath -m "$build")/unit_$unit" > "$log" 2>&1
  judge "unit_$unit" "$log" $?
done

# Top-level tests
while read -r name seed extra; do
  case "$name" in ''|\#*) continue ;; esac
  echo "test: $name seed $seed"
  log=$log_dir/${name}_$seed.log
  # shellcheck disable=SC2086
  timeout 1800 "$build/tb/Vfhd_tb" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +ram_seed="$seed" $extra > "$log" 2>&1
  judge "$name.$seed" "$log" $?
done < dv/tests/tests.txt

echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
