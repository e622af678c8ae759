#!/usr/bin/env bash
# sim_build.sh FILELIST TOP SEED LOG [randinit=MODULE] [+plusarg ...]: builds a test with the
# options of its run, as sim_run.sh takes them, and runs nothing
SIM_BUILD_ONLY=1 exec "$(dirname "$0")/sim_run.sh" "$@"
