#!/usr/bin/env bash
set -u

name=$1
build=$2
source_file=dv/model/$name.m
limit=300

# CONFIGURATIONS
# label | constant overrides (NAME=VALUE, comma separated) | expected failure or "pass"
# An expected failure may name several invariants, separated by semicolons, when
# the two checker threads can stop at any of them first.
case $name in
  miss_msg)
    configs=(
      "variant_b|ERRORS=false|pass"
      "variant_f|VARIANT_B=false|pass"
      "four_stale_demand|LINES=4,WAYS=4,MSHRS=4,VARIANT_B=false,ERRORS=false,FENCE_ONCE=true,FOUR_STALE_START=true,SERIAL_BURSTS=true,PROBES=false|pass"
      "four_stale_probe|LINES=4,WAYS=4,MSHRS=4,VARIANT_B=false,ERRORS=false,FENCE_ONCE=true,FOUR_STALE_START=true,SERIAL_BURSTS=true,REDIRECT_BUSY=false|pass"
      "no_move_record|MOVE_RECORD=false|valid line is whole and current;one fill per way"
      "no_drain|DRAIN_OWED=false|beat for an MSHR that does not expect it;valid line is whole and current"
      "second_mshr|STALE_REARM=false|one record per line"
      "stale_holds_way|STALE_HOLDS_WAY=true|a demand waits for a way that a stale record holds"
      "no_stale_window|STALE_WINDOW=false|valid line is whole and current;valid buffer line is whole and current"
      "pending_victim|PENDING_VICTIM=true|a used buffer line stays until it moves"
      "use_keeps_refill|USE_CANCELS=false|a used buffer line stays until it moves"
    )
    ;;
  miss_pipe)
    configs=(
      "variant_b|PROBE_REARM=false|pass"
      "variant_f|VARIANT_B=false|pass"
      "two_buffer_lines|PROBE_REARM=false,SLOTS=2|pass"
      "no_move_record|MOVE_RECORD=false|valid line is whole and current"
      "probe_beside_move|PROBE_YIELDS_TO_MOVE=false|one fill per buffer slot"
      "same_cycle_spared|SAME_CYCLE_STALE=false|valid line is whole and current"
      "second_mshr|STALE_REARM=false|one record per line"
      "no_stale_window|STALE_WINDOW=false|valid line is whole and current;valid buffer line is whole and current"
      "pending_victim|PENDING_VICTIM=true|a used buffer line stays until it moves"
      "use_keeps_refill|USE_CANCELS=false|a used buffer line stays until it moves"
    )
    ;;
  *)
    echo "FAIL $name: no such model"
    exit 1
    ;;
esac

for tool in rumur cc timeout; do
  if ! command -v $tool > /dev/null; then
    echo "FAIL $name: $tool is not installed (apt-get install rumur)"
    exit 1
  fi
done
if [ ! -f "$source_file" ]; then
  echo "FAIL $name: $source_file is missing"
  exit 1
fi

mkdir -p "$build"
failures=0
for row in "${configs[@]}"; do
  IFS='|' read -r label overrides expect <<< "$row"
  base=$build/${name}_$label

  # constants
  cp "$source_file" "$base.m"
  IFS=',' read -ra pairs <<< "$overrides"
  for pair in "${pairs[@]}"; do
    key=${pair%%=*}
    value=${pair#*=}
    if ! grep -q "^  $key: " "$base.m"; then
      echo "FAIL $name/$label: constant $key not found"
      failures=$((failures + 1))
      continue 2
    fi
    sed -i "s/^  $key: [^;]*;/  $key: $value;/" "$base.m"
  done

  # generate and build
  built=$(date +%s)
  if ! rumur --threads 2 --deadlock-detection off --colour off "$base.m" -o "$base.c" > "$base.gen.log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$base" "$base.c" -lpthread > "$base.cc.log" 2>&1; then
    echo "FAIL $name/$label: rumur or cc failed, see $base.gen.log and $base.cc.log"
    failures=$((failures + 1))
    continue
  fi

  # check
  start=$(date +%s)
  build_time=$((start - built))
  timeout $limit "$base" > "$base.log" 2>&1
  status=$?
  took=$(( $(date +%s) - start ))
  explored=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$base.log" | tail -1 | sed 's/^[[:space:]]*//')
  found=$(grep -E 'invariant "[^"]*" failed|liveness property "[^"]*" violated|assertion .* failed|failed$|cover "[^"]*" not hit' "$base.log" | head -1 | sed 's/^[[:space:]]*//')
  # every cover must be hit, and a passing run lists them
  covers=$(grep -E '^[[:space:]]*cover "[^"]*" hit [0-9]+ times' "$base.log" | sed 's/^[[:space:]]*/       /')

  if [ $status -eq 124 ]; then
    echo "FAIL $name/$label: no result within $limit s"
    failures=$((failures + 1))
  elif [ "$expect" = pass ]; then
    if [ $status -eq 0 ] && grep -q "No error found" "$base.log" && [ -n "$explored" ]; then
      echo "ok   $name/$label: $explored ($took s wall, built in $build_time s)"
      [ -n "$covers" ] && echo "$covers"
    else
      echo "FAIL $name/$label: ${found:-exit $status}, see $base.log"
      failures=$((failures + 1))
    fi
  else
    matched=""
    IFS=';' read -ra alternatives <<< "$expect"
    for alternative in "${alternatives[@]}"; do
      # invariants are quoted in the log, assertions follow their location
      if grep -q -e "\"$alternative\"" -e ": $alternative\$" "$base.log"; then
        matched=$alternative
      fi
    done
    if [ $status -ne 0 ] && [ -n "$matched" ]; then
      echo "ok   $name/$label: fails as expected on \"$matched\" ($explored)"
    else
      echo "FAIL $name/$label: expected a failure of \"$expect\", got ${found:-exit $status}, see $base.log"
      failures=$((failures + 1))
    fi
  fi
done

if [ $failures -eq 0 ]; then
  echo "PASS $name: ${#configs[@]} configurations"
  exit 0
fi
echo "FAIL $name: $failures of ${#configs[@]} configurations"
exit 1
