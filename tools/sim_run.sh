#!/usr/bin/env bash
# Runs one simulation: sim_run.sh FILELIST TOP SEED LOG [randinit=MODULE] [+plusarg ...]
set -u
filelist=$1; top=$2; seed=$3; log=$4; shift 4
args=()
for word in "$@"; do
  case "$word" in
    randinit=*) args+=(--two-state=random:"$seed" --two-state-module "${word#randinit=}") ;;
    *) args+=("$word") ;;
  esac
done

# sim_build.sh sets SIM_BUILD_ONLY, so a build check always takes the options of the run
mode=sim
[ -n "${SIM_BUILD_ONLY:-}" ] && mode=elab
rm -f "$log.status"
poppy "$mode" --threads 1 -f "$filelist" --top "$top" --seed "$seed" --status "$log.status" "${args[@]}" >"$log" 2>&1
result=$?

# A design the simulator refused never ran, and the mutant runs must not take that for a failed check
if [ "$(awk '{ print $1; exit }' "$log.status" 2>/dev/null)" = refused ]; then
  echo "BUILD FAILED: the simulator refused the design" >>"$log"
fi
exit $result
