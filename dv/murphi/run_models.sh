#!/usr/bin/env bash
# Model-check the coherence protocol and the home pipeline with rumur
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
src="$root/dv/murphi"
out="${1:-$root/build/murphi}"
limit=300
threads="${MURPHI_THREADS:-2}"

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_models: $tool not found (apt-get install rumur gcc)" >&2
    exit 1
  fi
done
mkdir -p "$out"

# name, model file, constant overrides
configs=(
  "protocol_base|lc_protocol.m|MAX_VERSION=1"
  "protocol_recall|lc_protocol.m|MAX_ACQUIRES=2 MAX_TAG_WRITES=1 MAX_VERSION=1"
  "protocol_buffers|lc_protocol.m|WAYS=2 MAX_VERSION=1"
  "protocol_reset|lc_protocol.m|MAX_ACQUIRES=2 MAX_TAG_WRITES=1 MAX_RESETS=1 MAX_VERSION=1 READ_ONLY_TAG=false RECALL_IN_RECOVERY_ONLY=true"
  "protocol_outage|lc_protocol.m|MAX_ACQUIRES=2 MAX_OUTAGES=1 TO_HOME_LOSS=true TO_PEER_LOSS=true"
  "protocol_resend|lc_protocol.m|MAX_ACQUIRES=2 MAX_RESETS=1"
  "pipeline|lc_pipeline.m|"
)

failed=0
printf '%-16s %-8s %12s %14s %8s\n' model result states rules seconds
for entry in "${configs[@]}"; do
  IFS='|' read -r name file overrides <<< "$entry"

  # copy and set constants
  model="$out/$name.m"
  cp "$src/$file" "$model"
  for pair in $overrides; do
    key="${pair%%=*}"
    value="${pair#*=}"
    if ! grep -q "^  $key: " "$model"; then
      echo "run_models: $name: no constant $key in $file" >&2
      exit 1
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$model"
  done

  # generate, build and run
  rumur --quiet --threads "$threads" --deadlock-detection stuck --output "$out/$name.c" "$model"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  status=0
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 || status=$?

  # last summary line
  summary="$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.' "$out/$name.log" | tail -n 1 || true)"
  states="$(sed -E 's/^[[:space:]]+([0-9]+) states.*/\1/' <<< "$summary")"
  rules="$(sed -E 's/.* ([0-9]+) rules fired.*/\1/' <<< "$summary")"
  seconds="$(sed -E 's/.* fired in ([0-9]+)s\./\1/' <<< "$summary")"

  if [ "$status" -eq 124 ]; then
    result=timeout
  elif [ -z "$summary" ]; then
    result=unparsed
  elif [ "$status" -eq 0 ] && grep -q '^[[:space:]]*No error found\.' "$out/$name.log"; then
    result=pass
  else
    result=FAIL
  fi
  printf '%-16s %-8s %12s %14s %8s\n' "$name" "$result" "${states:--}" "${rules:--}" "${seconds:--}"
  if [ "$result" != pass ]; then
    failed=1
    grep -m 3 -E 'error trace for|Assertion failed|invariant .* failed|liveness property|deadlock' \
      "$out/$name.log" >&2 || true
    echo "run_models: $name did not pass, see $out/$name.log" >&2
  fi
done
exit "$failed"
