#!/usr/bin/env bash
# Usage: elab.sh LOG TOP MACRO_LIST [-G NAME=VALUE ...] SOURCES...
# The macro models are read for their ports only and kept as black boxes.
set -euo pipefail

log=$1
top=$2
macro_list=$3
shift 3

macro_args=()
while read -r file; do
  [[ -z $file || $file == \#* ]] && continue
  macro_args+=(--ours "$file")
  name=$(basename "$file" .sv)
  if [[ $name == fake* ]]; then
    macro_args+=(--blackbox "$name")
  fi
done < "$macro_list"

mkdir -p "$(dirname "$log")"
status=0
gatesyn lint --top "$top" --rules chip --no-latches "${macro_args[@]}" "$@" > "$log" 2>&1 \
  || status=$?

# Any warning fails the step as well, since a guessed reading is no pass.
if grep -E '^(ERROR|Error|Warning)' "$log"; then
  status=1
fi
if (( status != 0 )); then
  echo "elab $(basename "$log" .log): failed (exit $status), log in $log"
  exit 1
fi
echo "elab $(basename "$log" .log): passed"
