#!/usr/bin/env bash
# Run the unit testbenches and every top-level test in dv/tests/tests.txt
set -u
build=${1:-build}
shift
jobs=${JOBS:-$(nproc)}
log_dir=$build/logs
mkdir -p "$log_dir"
rm -f "$log_dir/summary"
known=dv/tests/known_issues.txt
passed=0
failed=0
known_failed=0
names=()
logs=()

# Start one run in the background, keeping at most $jobs running
launch() {
  local name=$1 log=$2
  shift 2
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "start: $name"
  (
    start=$(date +%s)
    TIMEFORMAT='%U %S'
    { time "$@" > "$log" 2>&1; } 2> "$log.cpu"
    echo "exit $?" >> "$log"
    echo "$(($(date +%s) - start))" > "$log.seconds"
  ) &
  names+=("$name")
  logs+=("$log")
}

# Judge one run by its closing line and exit code
judge() {
  local name=$1 log=$2
  local rc summary seconds
  rc=$(tail -n 1 "$log" | sed -n 's/^exit //p')
  seconds=$(cat "$log.seconds" 2> /dev/null || echo "?")
  cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$log.cpu" 2> /dev/null)
  seconds="$seconds s, CPU ${cpu:-?}"
  summary=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ "${rc:-1}" -eq 0 ] && [ -n "$summary" ] && echo "$summary" | grep -qE ' 0 failed'; then
    echo "PASS $name ($summary, $seconds s)"
    passed=$((passed + 1))
  elif [ -f "$known" ] && grep -qx "$name" "$known"; then
    echo "KNOWN $name (exit ${rc:-none}, ${summary:-no summary line}, $seconds s), listed in $known"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $name (exit ${rc:-none}, ${summary:-no summary line}, $seconds s), log $log"
    tail -n 20 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
}

# Top-level runs that carry their own cycle limit are the longest, so they start first
runs=()
while read -r name seed extra; do
  case "$name" in '' | \#*) continue ;; esac
  runs+=("$name $seed $extra")
done < dv/tests/tests.txt
long=()
short=()
for run in "${runs[@]}"; do
  case "$run" in *+timeout=*) long+=("$run") ;; *) short+=("$run") ;; esac
done

# Start one top-level run. The wall-clock limit only catches a hung process, because every
# test has its own cycle watchdog, and it allows for a machine shared with other targets.
top_level() {
  local name seed extra bench=tb
  read -r name seed extra <<< "$1"
  # Rows with +reduced run on the reduced-size testbench
  case " $extra " in *" +reduced "*) bench=tb_reduced ;; esac
  # shellcheck disable=SC2086
  launch "$name.$seed" "$log_dir/${name}_$seed.log" \
    timeout 3600 "$build/$bench/Vfhd_tb" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +ram_seed="$seed" $extra
}

# Build the top-level testbenches side by side in the background, with the make arguments
# given after the build folder, so that the unit testbenches build beside them
tb_status=$log_dir/tb_build.status
rm -f "$tb_status"
if [ $# -gt 0 ]; then
  echo "build: make $*, log $log_dir/tb_build.log"
  (
    start=$(date +%s)
    make -s -j 2 "$@" > "$log_dir/tb_build.log" 2>&1
    status=$?
    echo "build: top-level testbench $([ $status -eq 0 ] && echo built || echo FAILED) in $(($(date +%s) - start)) s"
    echo "$status" > "$tb_status"
  ) &
  tb_pid=$!
fi

# Unit testbenches, two build threads each. The route update bench takes longer to build than
# the top level, so they start first. A unit folder with a runs file starts one run for each
# line of it, named by the line's suffix and given the rest of the line as make arguments. A
# runs file with no lines falls back to the plain run, so the unit is never dropped silently.
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ "$unit" = rupd ] && [ -n "${FHD_RUPD_BUILD:-}" ] && continue
  variants=()
  [ -f "${dir}runs" ] && mapfile -t variants < <(grep -Ev '^[[:space:]]*(#|$)' "${dir}runs")
  [ "${#variants[@]}" -gt 0 ] || variants=("")
  for variant in "${variants[@]}"; do
    read -r suffix arguments <<< "$variant"
    name=unit_$unit${suffix:+_$suffix}
    # shellcheck disable=SC2086
    launch "$name" "$log_dir/$name.log" \
      timeout 2400 make -s -C "$dir" run BUILD="$(realpath -m "$build")/$name" JOBS=2 $arguments
  done
done

# Run the route update bench from the build in FHD_RUPD_BUILD. CI builds that bench once,
# with coverage collection, for this suite and the mutants. Its coverage data goes to the
# coverage folder, or else beside its log. It starts when its build is ready, or with wait
# once every other run has started, so that it holds no run slot while it waits.
rupd_started=0
start_rupd() {
  [ -n "${FHD_RUPD_BUILD:-}" ] && [ "$rupd_started" = 0 ] || return 0
  [ "${1:-}" = wait ] || [ -f "$FHD_RUPD_BUILD/ready" ] || return 0
  rupd_started=1
  launch unit_rupd "$log_dir/unit_rupd.log" bash -c '
    echo "unit_rupd: waiting for the shared build in $1"
    while [ ! -f "$1/ready" ]; do sleep 10; done
    read -r status kind < "$1/ready"
    [ "$status" = 0 ] || { echo "FAIL: the shared route update build failed, log $1/log"; exit 1; }
    echo "unit_rupd: shared build ready ($kind)"
    FHD_COVERAGE_DIR=${FHD_COVERAGE_DIR:-$2} timeout 2400 make -s -C dv/unit/rupd run-built \
      BUILD="$1/build" LOGS="$2"' \
    _ "$FHD_RUPD_BUILD" "$(realpath -m "$build")/unit_rupd"
}

# Wait for the top-level testbench, and run no top-level test without it
if [ $# -gt 0 ]; then
  while kill -0 "$tb_pid" 2> /dev/null; do
    start_rupd
    sleep 5
  done
  wait "$tb_pid"
  if [ "$(cat "$tb_status" 2> /dev/null)" != 0 ]; then
    tail -n 40 "$log_dir/tb_build.log"
    start_rupd wait
    wait
    for index in "${!names[@]}"; do
      judge "${names[$index]}" "${logs[$index]}"
    done
    echo "FAIL top-level testbench build, log $log_dir/tb_build.log"
    echo "$passed passed, $((failed + 1)) failed" | tee "$log_dir/summary"
    exit 1
  fi
fi

for run in "${long[@]}"; do
  start_rupd
  top_level "$run"
done

# The other top-level runs in list order
for run in "${short[@]}"; do
  start_rupd
  top_level "$run"
done
start_rupd wait
wait

for index in "${!names[@]}"; do
  judge "${names[$index]}" "${logs[$index]}"
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed" | tee "$log_dir/summary"
[ "$failed" -eq 0 ]
