#!/usr/bin/env bash
# Runs one simulation from a random initial state that the log can repeat
#
# usage: sim.sh NAME LOG BINARY [PLUSARGS...]
#
# The initial state comes from Verilator's +verilator+rand+reset+2 with a seed
# drawn from the test name, its +seed and its initial state number
# (+initial_state=K, default 1, taken out of the simulator's arguments). The
# log starts with the seed and the command that repeats the run.
set -u

name=$1
log=$2
binary=$3
shift 3

seed=1
state=1
args=()
for arg in "$@"; do
  case "$arg" in
    +initial_state=*) state=${arg#+initial_state=} ;;
    +seed=*)
      seed=${arg#+seed=}
      args+=("$arg")
      ;;
    *) args+=("$arg") ;;
  esac
done

# Verilator reads a zero seed as a request for a fresh one, so we keep it
# between 1 and 2^31 - 1
hash=$(printf '%s %s %s' "$name" "$seed" "$state" | md5sum | cut -c1-8)
initial_seed=$(((16#$hash % 2147483646) + 1))

command=("$binary" "${args[@]}" +verilator+rand+reset+2 +verilator+seed+$initial_seed)
{
  echo "initial state $state of $name: +verilator+seed+$initial_seed"
  echo "repeat with: ${command[*]}"
} >"$log"

if [ -n "${SIM_TIMEOUT:-}" ]; then
  timeout "$SIM_TIMEOUT" "${command[@]}" >>"$log" 2>&1
else
  "${command[@]}" >>"$log" 2>&1
fi
