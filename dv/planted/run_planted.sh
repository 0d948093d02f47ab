#!/usr/bin/env bash
# Build each deliberate test bug of dv/planted/planted.tsv in its own copy and run its test
set -u
build=$(realpath -m "${1:-build}")/planted
only=${2:-}
table=dv/planted/planted.tsv
jobs=${JOBS:-2}
caught=0
missed=0
mkdir -p "$build"

while IFS=$'\t' read -r id file old new test seed effect; do
  case "$id" in '' | \#*) continue ;; esac
  if [ -n "$only" ] && [ "$id" != "$only" ]; then continue; fi
  copy=$build/$id
  log=$build/$id.log
  echo "planted: $id in $file, test $test seed $seed"

  # Copy the tracked files and apply the one-line change, which must match exactly once
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z --cached --others --exclude-standard |
    rsync -a --from0 --files-from=- ./ "$copy/"
  if ! python3 - "$copy/$file" "$old" "$new" <<'EOF'; then
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"{path}: old text found {text.count(old)} times")
open(path, "w").write(text.replace(old, new))
EOF
    echo "MISSED $id: line not found, the row needs a new line"
    missed=$((missed + 1))
    continue
  fi

  # Build without the bound checkers and run; a build error is reported, never counted as caught
  if ! make -s -C "$copy" tb BUILD=build JOBS="$jobs" CHK_FILES= > "$log" 2>&1; then
    echo "MISSED $id: the copy does not build, log $log"
    missed=$((missed + 1))
    continue
  fi
  "$copy/build/tb/Vfhd_tb" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +ram_seed="$seed" >> "$log" 2>&1
  differs=$(grep -c 'ERROR result differs' "$log")
  below=$(sed -n 's/^Order: .*, \([0-9]*\) results below it$/\1/p' "$log" | tail -n 1)
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ "$differs" -gt 0 ]; then
    echo "CAUGHT $id: results differ, ${below:-no count of} results below the floor (${summary:-no summary line}), log $log"
    caught=$((caught + 1))
  else
    echo "MISSED $id: no result differs (${summary:-no summary line}), log $log"
    missed=$((missed + 1))
  fi
done < "$table"

echo "planted: $caught caught, $missed missed"
[ "$missed" -eq 0 ]
