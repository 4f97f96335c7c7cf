#!/bin/sh
# ============================================================================
# run_models.sh : check every protocol model with rumur
# ============================================================================

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build="$root/build/murphi"
limit=300

mkdir -p "$build"
status=0

# model name and its deadlock mode
for entry in ebl_fence:stuck ebl_epoch:stuttering; do
    model=${entry%%:*}
    deadlock=${entry#*:}
    log="$build/$model.log"

    if ! rumur --quiet --colour off --deadlock-detection "$deadlock" \
            --output "$build/$model.c" "$here/$model.m"; then
        echo "$model: FAIL (rumur)"
        status=1
        continue
    fi

    if ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
        echo "$model: FAIL (compile)"
        status=1
        continue
    fi

    start=$(date +%s)
    timeout "$limit" "$build/$model" > "$log" 2>&1
    result=$?
    seconds=$(( $(date +%s) - start ))
    states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

    if [ "$result" -eq 124 ]; then
        echo "$model: FAIL (timeout after ${limit} s)"
        status=1
    elif [ "$result" -ne 0 ] || ! grep -q 'No error found' "$log"; then
        echo "$model: FAIL (see $log)"
        status=1
    else
        echo "$model: PASS (${states:-?} states, ${seconds} s)"
    fi
done

exit $status
