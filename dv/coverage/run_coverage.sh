#!/usr/bin/env bash
# Line, branch and cover point coverage of the RTL under Verilator: run_coverage.sh [runs|report]
# (make runs each test with the stage one)
# Exits 0 when the targets are met, 1 when a target is missed and all else ran, and 2 when
# anything broke: a build, a run that failed or did not finish, or the report itself.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
stage=${1:-all}
out=${COVERAGE_DIR:-build/coverage}
jobs=${JOBS:-$(nproc)}
filter=${TESTS:-}
known=dv/known_issues.list
start=$SECONDS
export out known
export RUN_TIMEOUT=${RUN_TIMEOUT:-900} TOP_RUN_TIMEOUT=${TOP_RUN_TIMEOUT:-7200}

# CPU seconds of the children from a file written by times, which must run in the shell
# that waited for them (a command substitution would see none)
cpu_seconds() {
  awk 'NR == 2 { split($1, u, "m"); split($2, s, "m"); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' "$1"
}

# Build options. Verilator expands every task call of a testbench's initial block into
# one coroutine, tens of megabytes with its loops unrolled, and gathers every coverage
# point of the design into one set-up function, and gcc spends most of the build on these
# two. So the cold code (OPT_SLOW) and any file over 4 MB (large_files.mk) are compiled at
# -O0, and the rest with little optimization, since the unit runs take seconds. At -O1 the
# system build's set-up function alone took gcc over 14 CPU minutes, and 18 s at -O0.
# Note that --unroll-count 1 shrinks the coroutines fourfold but changed the outcome of
# formal_slots seed 2 (an assertion failed), so loops are unrolled as Verilator chooses.
compile_opt=${COMPILE_OPT:-"-O1 -fno-inline -fno-tree-pta"}
slow_opt=-O0
large_opt=${LARGE_OPT:--O0}

# The chain, network and system testbenches run for minutes, so their model is built at
# -O2, and only their large coroutine file gets the unit options. With the unit options the
# system build took about 750 CPU seconds less, and each of its runs twice as many.
top_compile_opt="-O2"
verilate_options=(--cc --exe --main --timing --assert --coverage-line --coverage-user
  --x-assign unique --x-initial unique -Wno-fatal
  dv/coverage/coverage.vlt --prefix Vtb -o sim)

# The test plan's cover points are bound into every build of the whole design
cover_points=dv/coverage/cover_points.f

top_level() {
  [[ $1 == dv/top/* || $1 == dv/net/* ]]
}

long_runs() {
  top_level "$1" || [[ $1 == dv/system/* ]]
}

source_files() {
  local word path
  while read -r word path; do
    if [ "$word" = -f ]; then
      source_files "$path"
    elif [[ $word == *.sv || $word == *.v ]]; then
      echo "$word"
    fi
  done <"$1"
}

# One run: PASS, FAIL, TIMEOUT or NOT_BUILT on a line of results.txt
run_one() {
  local key=$1 name=$2 filelist=$3 top=$4 seed=$5; shift 5
  local dir="$out/runs/$name.s$seed" args=(+verilator+seed+"$seed") word status limit cpu
  if [ ! -x "$out/obj/$key/sim" ]; then
    echo "NOT_BUILT $name seed=$seed log=$out/obj/$key.log"
    return
  fi
  for word in "$@"; do
    case "$word" in
      randinit=*) args+=(+verilator+rand+reset+2) ;;
      +*) args+=("$word") ;;
      -G*) ;;
      *)
        echo "UNSUPPORTED $name seed=$seed flag=$word"
        return
        ;;
    esac
  done
  mkdir -p "$dir"
  limit=$RUN_TIMEOUT
  top_level "$filelist" && limit=$TOP_RUN_TIMEOUT
  timeout "$limit" "$out/obj/$key/sim" "${args[@]}" \
    +verilator+coverage+file+"$dir/partial.dat" >"$dir/run.log" 2>&1
  status=$?
  times >"$dir/times.txt"
  cpu=cpu=$(cpu_seconds "$dir/times.txt")s
  # A run that stops at time 0 has seen no stimulus, whatever it printed
  if grep -q '\$finish at 0s;' "$dir/run.log"; then
    echo "FAIL $name seed=$seed ended at time 0 $cpu log=$dir/run.log"
  elif [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log"; then
    mv "$dir/partial.dat" "$dir/coverage.dat"
    echo "PASS $name seed=$seed $cpu"
  elif [ "$status" -eq 124 ]; then
    echo "TIMEOUT $name seed=$seed $cpu log=$dir/run.log"
  else
    echo "FAIL $name seed=$seed exit=$status $cpu log=$dir/run.log"
  fi
}

runs() {
  rm -rf "$out/obj" "$out/runs" "$out/merged.dat" "$out/verdict"
  mkdir -p "$out/obj" "$out/runs"

  # Test lines, one per seed, each tagged with its build. A list of FIRST_SEED_LISTS runs
  # only the first seed of each test here, but for the tests of ALL_SEED_TESTS, and its
  # other seeds in the simulator (make test-top). Tests of SIMULATOR_TESTS run there alone.
  local lists=${TEST_LIST:-$(ls dv/unit/*/tests.list dv/formal/tests.list dv/system/tests.list)}
  local list
  for list in $lists; do
    grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name filelist top seeds flags; do
      [ -n "$filter" ] && ! [[ " $filter " == *" $name "* ]] && continue
      [[ " ${SIMULATOR_TESTS:-} " == *" $name "* ]] && continue
      [[ " ${FIRST_SEED_LISTS:-} " == *" $list "* && " ${ALL_SEED_TESTS:-} " != *" $name "* ]] &&
        seeds=${seeds%%,*}
      params=$(for word in ${flags:-}; do [[ $word == -G* ]] && printf '%s ' "$word"; done)
      key=$(echo "${filelist%.f}_${top}_${params}" | tr -c 'A-Za-z0-9_\n' '_' | sed 's/_*$//')
      for seed in ${seeds//,/ }; do
        echo "$key $name $filelist $top $seed ${flags:-}"
      done
    done
  done | sed 's/[[:space:]]*$//' >"$out/runs.txt"
  [ -s "$out/runs.txt" ] || { echo "no test selected"; return 2; }

  # One build per filelist, top and parameter set (-G is a build option in Verilator), and
  # each run as soon as its build is done. Make starts the largest sources first, and the
  # runs of a finished build ahead of the builds that have not started.
  awk '!seen[$1]++ { printf "%s %s %s", $1, $3, $4; for (i = 7; i <= NF; i++) printf " %s", $i; print "" }' \
    "$out/runs.txt" >"$out/builds.txt"
  : >"$out/build_failed.txt"
  : >"$out/results.txt"
  local order key filelist top flags params make_options index=0
  order=$(while read -r key filelist top flags; do
    echo "$(source_files "$filelist" | sort -u | xargs -r cat 2>/dev/null | wc -c) $key"
  done <"$out/builds.txt" | sort -rn | awk '{ print $2 }')
  {
    printf 'all:'
    for key in $order; do
      printf ' %s' "$key" $(awk -v key="$key" '$1 == key { printf "run%d ", NR }' "$out/runs.txt")
    done
    echo
    # Verilator's runtime is the same for every unit build, so it is compiled once and
    # copied into each build folder before its make, which then takes it as up to date
    printf 'runtime:\n\t@(verilator %s dv/coverage/wc_cover_runtime.sv --top-module wc_cover_runtime -Mdir %s && $(MAKE) -C %s -f Vtb.mk OPT_GLOBAL=-O1) >%s 2>&1 || echo runtime >>%s; times >%s\n' \
      "${verilate_options[*]}" "$out/obj/runtime" "$out/obj/runtime" "$out/obj/runtime.log" "$out/build_failed.txt" "$out/obj/runtime.times"
    while read -r key filelist top flags; do
      params=$(for word in $flags; do [[ $word == -G* ]] && printf ' %s' "$word"; done)
      source_files "$filelist" | grep -qx rtl/wc_gptp.sv && params="$params -f $cover_points"
      if long_runs "$filelist"; then
        copy=true
        make_options="-f Vtb.mk -f $root/dv/coverage/large_files.mk OPT_FAST=\"$top_compile_opt\" OPT_SLOW=$slow_opt OPT_GLOBAL=-O2 LARGE_OPT=\"$compile_opt\""
      else
        copy="cp $out/obj/runtime/verilated*.o $out/obj/$key/"
        make_options="-f Vtb.mk -f $root/dv/coverage/large_files.mk OPT_FAST=\"$compile_opt\" OPT_SLOW=$slow_opt OPT_GLOBAL=-O1 LARGE_OPT=$large_opt"
      fi
      printf '%s: runtime\n\t@(verilator %s -f %s --top-module %s%s -Mdir %s && %s && $(MAKE) -C %s %s) >%s 2>&1 || echo %s >>%s; times >%s\n' \
        "$key" "${verilate_options[*]}" "$filelist" "$top" "$params" "$out/obj/$key" "$copy" "$out/obj/$key" \
        "$make_options" "$out/obj/$key.log" "$key" "$out/build_failed.txt" "$out/obj/$key.times"
    done <"$out/builds.txt"
    while read -r key rest; do
      index=$((index + 1))
      printf 'run%d: %s\n\t@%s one %s %s >>%s\n' "$index" "$key" "$0" "$key" "$rest" "$out/results.txt"
    done <"$out/runs.txt"
  } >"$out/obj/build.mk"
  make -s -j "$jobs" -f "$out/obj/build.mk" all
  times >"$out/times_runs.txt"
  echo "builds and runs took $((SECONDS - start)) s and $(cpu_seconds "$out/times_runs.txt") CPU seconds with $jobs jobs"
  return 0
}

report() {
  local failed=0 data status name rest log
  [ -s "$out/runs.txt" ] || { echo "no runs to report: $out/runs.txt is missing"; return 2; }
  mapfile -t data < <(find "$out/runs" -name coverage.dat | sort)
  rm -f "$out/merged.dat" "$out/verdict"
  if [ "${#data[@]}" -gt 0 ]; then
    verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 || failed=2
  fi
  echo
  # shellcheck disable=SC2086
  python3 dv/coverage/report.py "$out/merged.dat" "$out/runs.txt" "$out" ${SIMULATOR_LOGS:-} | tee "$out/report.txt"
  status=${PIPESTATUS[0]}
  [ "$status" -gt "$failed" ] && failed=$status

  # Runs that failed, did not finish or left no result
  while read -r key name filelist top seed flags; do
    grep -q " $name seed=$seed\( \|$\)" "$out/results.txt" || echo "NO_RESULT $name seed=$seed" >>"$out/results.txt"
  done <"$out/runs.txt"
  echo
  echo "$(grep -c '^PASS' "$out/results.txt") of $(wc -l <"$out/runs.txt") runs passed under Verilator"
  while read -r key; do
    echo "BUILD_FAILED $key log=$out/obj/$key.log"
    grep -m 3 -E '%Error|error:' "$out/obj/$key.log" | sed 's/^/    /'
    failed=2
  done <"$out/build_failed.txt"
  while read -r status name rest; do
    # A test that fails under Verilator alone is listed as NAME@verilator and runs in the
    # simulator as well (simulator_runs.py)
    if [ -f "$known" ] && grep -qE "^${name}(@verilator)?([[:space:]]|$)" "$known"; then
      echo "known issue: $status $name $rest"
    else
      echo "$status $name $rest"
      log=${rest##*log=}
      [ -f "$log" ] && grep -m 1 -E '%Error|%Fatal|FAIL' "$log" | sed 's/^/    /'
      failed=2
    fi
  done < <(grep -v '^PASS' "$out/results.txt")

  # CPU seconds of each build and of the runs
  for key in runtime $(awk '{ print $1 }' "$out/builds.txt"); do
    [ -f "$out/obj/$key.times" ] && echo "$(cpu_seconds "$out/obj/$key.times") $key"
  done | sort -rn >"$out/build_cpu.txt"
  awk '{ total += $1 } END { printf "CPU seconds of the %d builds: %d", NR, total }' "$out/build_cpu.txt"
  awk 'NR == 1 { printf ", largest %s with %d\n", $2, $1 }' "$out/build_cpu.txt"
  awk '{ for (i = 3; i <= NF; i++) if ($i ~ /^cpu=/) { cpu = substr($i, 5) + 0; total += cpu; if (cpu > most) { most = cpu; name = $2 } } }
       END { printf "CPU seconds of the %d runs: %d, longest %s with %d\n", NR, total, name, most }' "$out/results.txt"
  return "$failed"
}

# The verdict file tells a missed target from a broken step, which make's exit status does not
verdict() {
  local words=(met missed broken)
  echo "${words[$1]}" >"$out/verdict"
  echo "coverage verdict: ${words[$1]}"
}

case "$stage" in
  one) shift; run_one "$@" ;;
  runs) runs; exit $? ;;
  report)
    report
    result=$?
    verdict "$result"
    exit "$result"
    ;;
  all)
    runs
    status=$?
    report
    result=$?
    [ "$status" -gt "$result" ] && result=$status
    verdict "$result"
    times >"$out/times.txt"
    echo "coverage took $((SECONDS - start)) s and $(cpu_seconds "$out/times.txt") CPU seconds with $jobs jobs"
    exit "$result"
    ;;
  *) echo "unknown stage $stage"; exit 2 ;;
esac
