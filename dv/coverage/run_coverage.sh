#!/usr/bin/env bash
# Line and branch coverage of the RTL over every test list, under Verilator
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=${COVERAGE_DIR:-build/coverage}
jobs=${JOBS:-$(nproc)}
filter=${TESTS:-}
known=dv/known_issues.list
start=$SECONDS
export out
export RUN_TIMEOUT=${RUN_TIMEOUT:-900}

# Build options. Some testbenches expand their tasks into one coroutine of
# several megabytes. On the largest (rx_dispatch) gcc took about 440 s of CPU
# at plain -O1 and about 310 s without inlining and points-to analysis.
compile_opt="-O1 -fno-inline -fno-tree-pta"

# The chain and network testbenches run for many CPU minutes, so their model is
# built at -O2. Only their one large coroutine keeps the cheap options (large_files.mk).
top_compile_opt="-O2"
export TOP_RUN_TIMEOUT=${TOP_RUN_TIMEOUT:-7200}
verilate_options=(--cc --exe --main --timing --assert --coverage-line --coverage-user
  --x-assign unique --x-initial unique -Wno-fatal
  dv/coverage/coverage.vlt --prefix Vtb -o sim)

# The test plan's cover points are bound into every build of the whole design
cover_points=dv/coverage/cover_points.f

rm -rf "$out/obj" "$out/runs" "$out/annotated" "$out/merged.dat"
mkdir -p "$out/obj" "$out/runs"

# Test lines, one per seed, each tagged with its build
if [ -n "${TEST_LIST:-}" ]; then
  lists=$TEST_LIST
else
  lists=$(ls dv/unit/*/tests.list dv/*/tests.list dv/net/tests_short.list 2>/dev/null)
fi
[ -n "$lists" ] || { echo "no test list"; exit 1; }
cat $lists | grep -v '^\s*#' | grep -v '^\s*$' | while read -r name filelist top seeds flags; do
  [ -n "$filter" ] && ! [[ " $filter " == *" $name "* ]] && continue
  params=$(for word in ${flags:-}; do [[ $word == -G* ]] && printf '%s ' "$word"; done)
  key=$(echo "${filelist%.f}_${top}_${params}" | tr -c 'A-Za-z0-9_\n' '_' | sed 's/_*$//')
  for seed in ${seeds//,/ }; do
    echo "$key $name $filelist $top $seed ${flags:-}"
  done
done | sed 's/[[:space:]]*$//' >"$out/runs.txt"
[ -s "$out/runs.txt" ] || { echo "no test selected"; exit 1; }

# One build per filelist, top and parameter set, because -G is a build option
# in Verilator. The builds share one job server, the largest sources first.
source_bytes() {
  local word path
  while read -r word path; do
    if [ "$word" = -f ]; then
      source_bytes "$path"
    elif [[ $word == *.sv || $word == *.v ]]; then
      echo "$word"
    fi
  done <"$1"
}

top_level() {
  [[ $1 == dv/top/* || $1 == dv/net/* ]]
}
export -f top_level

awk '!seen[$1]++ { printf "%s %s %s", $1, $3, $4; for (i = 7; i <= NF; i++) printf " %s", $i; print "" }' \
  "$out/runs.txt" >"$out/builds.txt"
: >"$out/build_failed.txt"
order=$(while read -r key filelist top flags; do
  echo "$(source_bytes "$filelist" | sort -u | xargs -r cat 2>/dev/null | wc -c) $key"
done <"$out/builds.txt" | sort -rn | awk '{ print $2 }')
{
  echo "all: $(echo $order)"
  while read -r key filelist top flags; do
    params=$(for word in $flags; do [[ $word == -G* ]] && printf ' %s' "$word"; done)
    source_bytes "$filelist" | grep -qx rtl/wc_gptp.sv && params="$params -f $cover_points"
    if top_level "$filelist"; then
      make_options="-f Vtb.mk -f $root/dv/coverage/large_files.mk OPT_FAST=\"$top_compile_opt\" OPT_SLOW=-O1 OPT_GLOBAL=-O2"
    else
      make_options="-f Vtb.mk OPT_FAST=\"$compile_opt\" OPT_SLOW=\"$compile_opt\" OPT_GLOBAL=-O1"
    fi
    printf '%s:\n\t@(verilator %s -f %s --top-module %s%s -Mdir %s && $(MAKE) -C %s %s) >%s 2>&1 || echo %s >>%s\n' \
      "$key" "${verilate_options[*]}" "$filelist" "$top" "$params" "$out/obj/$key" "$out/obj/$key" \
      "$make_options" "$out/obj/$key.log" "$key" "$out/build_failed.txt"
  done <"$out/builds.txt"
} >"$out/obj/build.mk"
make -s -j "$jobs" -f "$out/obj/build.mk" all
build_time=$((SECONDS - start))

# Runs. Only passing runs add coverage data.
run_one() {
  local key=$1 name=$2 filelist=$3 top=$4 seed=$5; shift 5
  local dir="$out/runs/$name.s$seed" args=(+verilator+seed+"$seed") word status limit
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
  if [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log"; then
    mv "$dir/partial.dat" "$dir/coverage.dat"
    echo "PASS $name seed=$seed"
  elif [ "$status" -eq 124 ]; then
    echo "TIMEOUT $name seed=$seed log=$dir/run.log"
  else
    echo "FAIL $name seed=$seed exit=$status log=$dir/run.log"
  fi
}
export -f run_one

for key in $order; do grep "^$key " "$out/runs.txt"; done |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ >"$out/results.txt"

# Merge and report
failed=0
mapfile -t data < <(find "$out/runs" -name coverage.dat | sort)
if [ "${#data[@]}" -gt 0 ]; then
  verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 || failed=1
  verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >>"$out/merge.log" 2>&1 || failed=1
fi
echo
python3 dv/coverage/report.py "$out/merged.dat" "$out/runs.txt" | tee "$out/report.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || failed=1

# What failed, including any run that left no result
while read -r key name filelist top seed flags; do
  grep -q " $name seed=$seed\( \|$\)" "$out/results.txt" || echo "NO_RESULT $name seed=$seed" >>"$out/results.txt"
done <"$out/runs.txt"
echo
echo "$(grep -c '^PASS' "$out/results.txt") of $(wc -l <"$out/runs.txt") runs passed under Verilator"
while read -r key; do
  echo "BUILD_FAILED $key log=$out/obj/$key.log"
  grep -m 3 -E '%Error|error:' "$out/obj/$key.log" | sed 's/^/    /'
  failed=1
done <"$out/build_failed.txt"
while read -r status name rest; do
  if [ -f "$known" ] && grep -qE "^${name}([[:space:]]|$)" "$known"; then
    echo "known issue: $status $name $rest"
  else
    echo "$status $name $rest"
    log=${rest##*log=}
    [ -f "$log" ] && grep -m 1 -E '%Error|%Fatal|FAIL' "$log" | sed 's/^/    /'
    failed=1
  fi
done < <(grep -v '^PASS' "$out/results.txt")
# times runs in this shell, since a subshell would see none of the builds and runs
times >"$out/times.txt"
cpu=$(awk 'NR == 2 { split($1, u, "m"); split($2, s, "m"); printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' "$out/times.txt")
echo "coverage took $((SECONDS - start)) s and $cpu CPU seconds, of which builds $build_time s, with $jobs jobs"
exit "$failed"
