#!/usr/bin/env bash
set -euo pipefail

id=${1:?usage: dv/mutants/run.sh ID}
table=dv/mutants/mutants.tsv
dir=build/mutants/$id
status=build/mutants/$id.status

IFS=$'\t' read -r _ file line _ old new test waiver < <(awk -F'\t' -v id="$id" '$1 == id' "$table")

# COPY AND APPLY
rm -rf "$dir"
mkdir -p "$dir"
cp -r Makefile rtl dv include tools syn "$dir"/
# A line that moved is found by its text, if it is there exactly once.
code_lines=$(sed 's|//.*||; s/^[[:space:]]*//; s/[[:space:]]*$//' "$file" |
  awk -v old="$old" '$0 == old {print NR}')
if ! printf '%s\n' "$code_lines" | grep -qx "$line"; then
  if [ "$(printf '%s\n' "$code_lines" | grep -c .)" -ne 1 ]; then
    echo "GONE" > "$status"
    echo "$id GONE: $file no longer holds '$old' at line $line"
    exit 0
  fi
  echo "$id: $file:$line moved to line $code_lines"
  line=$code_lines
fi
NEW="$new" LINE="$line" OLD="$old" python3 - "$dir/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
lines[number] = lines[number].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))
PY

# BUILD
if ! (cd "$dir" && slang --quiet --ignore-unknown-modules -I rtl "$file") > "$dir/build.log" 2>&1; then
  echo "NOBUILD" > "$status"
  echo "$id NOBUILD: see $dir/build.log"
  exit 0
fi

# PROOF
# A row whose test is sby:<setup> is proved equivalent by that setup, against
# the mutated copy renamed <module>_mutant. The proof runs every time, so that a
# changed design cannot leave a stale result.
if [[ $test == sby:* ]]; then
  setup=${test#sby:}
  module=$(basename "$file" .v)
  mkdir -p "$dir/equiv"
  sed "s/^module $module /module ${module}_mutant /" "$dir/$file" > "$dir/equiv/${module}_mutant.v"
  if [ ! -f "$setup.sby" ]; then
    verdict=MISSING
  elif sby -f -d "$dir/proof" "$setup.sby" > "$dir/proof.log" 2>&1; then
    verdict=EQUIVALENT
  elif grep -q 'DONE (ERROR' "$dir/proof.log"; then
    verdict=ERROR
  else
    verdict=SURVIVED
  fi
  echo "$verdict" > "$status"
  echo "$id $verdict: $file:$line $test"
  exit 0
fi

# RUN
make -s -C "$dir" TESTS="$test" test > "$dir/run.log" 2>&1 || true
result=$(cut -d' ' -f1 "$dir/build/test/$test.status" 2>/dev/null || echo MISSING)
case $result in
  FAIL) verdict=KILLED ;;
  PASS) verdict=${waiver:+WAIVED}; verdict=${verdict:-SURVIVED} ;;
  *) verdict=$result ;;
esac
echo "$verdict" > "$status"
echo "$id $verdict: $file:$line $test${waiver:+ ($waiver)}"
