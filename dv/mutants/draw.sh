#!/usr/bin/env bash
# Draw mutant lines once with shuf and pick each fault from a fixed operator list.
# Usage: [FIRST=N] [SKIP=table] draw.sh COUNT SEED FILE...
# Prints rows: id, file, line, class, old text, new text (tab separated, text trimmed).
# A later draw numbers its rows from FIRST and passes over lines whose text SKIP already holds.
set -euo pipefail
shopt -u patsub_replacement 2>/dev/null || true
count=$1 seed=$2
shift 2
operators=('==@!=' '!=@==' '&&@||' '||@&&' "1'b1@1'b0" "1'b0@1'b1" ' + 1@ - 1' ' - 1@ + 1' '& ~@& ' ' & @ | ' ' | @ & ')
control='valid|ready|state|grant|req|done|busy|count|ptr|ack|stall|full|empty|pending|hold|restart|retire'
candidates=$(mktemp)
taken=$(mktemp)
[ -z "${SKIP:-}" ] || cut -f5 "$SKIP" >"$taken"

for file in "$@"; do
  awk -v f="$file" '!/^[[:space:]]*\/\// && !/^[[:space:]]*(input|output|wire|reg|localparam|parameter|assert|cover|for)[[:space:](]/ && !/^[[:space:]]*(end|begin|default)/ && !/`define/ { print f "\t" NR "\t" $0 }' "$file"
done | while IFS=$'\t' read -r file line text; do
  for op in "${operators[@]}"; do
    if [[ $text == *"${op%%@*}"* ]]; then
      printf '%s\t%s\t%s\n' "$file" "$line" "$text"
      break
    fi
  done
done | shuf --random-source=<(yes "$seed") >"$candidates"

id=0 ctl=0 dat=0 half=$((count / 2))
while IFS=$'\t' read -r file line text && [ "$id" -lt "$count" ]; do
  if grep -Eq "$control" <<<"$text"; then
    class=control
    [ "$ctl" -lt "$half" ] || continue
  else
    class=data
    [ "$dat" -lt $((count - half)) ] || continue
  fi
  mapfile -t order < <(printf '%s\n' "${operators[@]}" | shuf --random-source=<(yes "$seed$line"))
  for op in "${order[@]}"; do
    old=${op%%@*} new=${op#*@}
    [[ $text == *"$old"* ]] || continue
    trimmed=$(sed 's/^[[:space:]]*//' <<<"$text")
    grep -qxF -- "$trimmed" "$taken" && break
    id=$((id + 1))
    [ "$class" = control ] && ctl=$((ctl + 1)) || dat=$((dat + 1))
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' $((id + ${FIRST:-1} - 1)) "$file" "$line" "$class" "$trimmed" "${trimmed/"$old"/$new}"
    break
  done
done <"$candidates"
rm -f "$candidates" "$taken"
