#!/usr/bin/env bash
# ==============================================================================
# pnr.sh : run the OpenROAD flow on one unit
# ==============================================================================

set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 UNIT [layout | synth | netlist | FLOW_TARGET...]" >&2
  exit 2
fi

unit=$1
shift

syn_dir=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$syn_dir")
work=${BUILD:-$root/build}/pnr/$unit${TOP_SIZE:+-$TOP_SIZE}

# Yosys abc hangs under a dumb terminal or a long TMPDIR
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

# The detailed router's memory grew with every batch of routing workers
# under glibc's allocator, which keeps what the workers free, and fell back
# after each batch under jemalloc, so jemalloc is taken where installed
jemalloc=$(/sbin/ldconfig -p 2>/dev/null | awk '/libjemalloc\.so\.2 / {print $NF; exit}')
if [ -n "$jemalloc" ]; then
  export LD_PRELOAD=$jemalloc${LD_PRELOAD:+:$LD_PRELOAD}
else
  echo "pnr.sh: no libjemalloc.so.2, so detailed routing may need more memory" >&2
fi

flow() {
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$syn_dir/config.mk" \
    DESIGN_NAME="$unit" \
    WORK_HOME="$work" \
    NUM_CORES="${NUM_CORES:-$(nproc)}" \
    "$@"
}

# Slack report of one stage, which must end in a pass
check() {
  SLACK_STAGE=$1 flow run RUN_SCRIPT="$syn_dir/slack.tcl" \
    RUN_LOG_NAME_STEM="slack_$1"
  log=$(find "$work/logs" -name "slack_$1.log")
  if [ "$1" = synth ]; then
    grep -q "^cells total" "$log"
    echo "slack report $log"
  fi
  grep -q "^$1 result: pass" "$log"
}

mkdir -p "$work"
cd "$work"

case "${1:-layout}" in
  layout)
    flow finish
    # The abstract is written before the check, so that a parent can be
    # assembled and timed on a block that misses its own port budgets
    flow generate_abstract
    check final
    ;;
  synth)
    flow synth
    check synth
    ;;
  netlist)
    flow synth
    echo "netlist $(find "$work/results" -name 1_2_yosys.v)"
    ;;
  *)
    flow "$@"
    ;;
esac
