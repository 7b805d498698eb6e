#!/usr/bin/env bash
# draw: pick one-line faults into dv/mutants/table.tsv (appends new rows only)
# run:  apply each enabled row to a copy and expect its test to fail
set -euo pipefail

cd "$(dirname "$0")/.."
table=dv/mutants/table.tsv
enabled=dv/mutants/enabled_units.txt
work=build/mutants

control_re='valid|ready|state|count|ptr|busy|idle|done|last|first|enable|_en\b|start|clear|drain|free|full|empty|error|if \('
operators=('==:!=' '!=:==' '&&:||' '||:&&' '<=:<' '>=:>' ' < : <= ' ' > : >= ' ' + : - ' ' - : + ' "1'b1:1'b0" "1'b0:1'b1" '~:' '<<:>>' '>>:<<')

draw() {
  local count=$1 seed=$2
  local candidates
  candidates=$(mktemp)
  for unit in $(cat dv/mutants/units.txt); do
    for file in rtl/"$unit"/*.sv; do
      awk -v file="$file" -v unit="$unit" '
        /^[[:space:]]*\/\// { next }
        /^[[:space:]]*(logic|input|output|localparam|parameter|typedef|import|module|endmodule)/ { next }
        { print unit "\t" file "\t" NR "\t" $0 }' "$file"
    done
  done >"$candidates"

  local half=$((count / 2))
  [[ -f $table ]] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"
  local next_id
  next_id=$(($(wc -l <"$table")))
  for class in control data; do
    local want=$half pattern
    [[ $class == data ]] && want=$((count - half))
    [[ $class == control ]] && pattern="-P" || pattern="-vP"
    while IFS=$'\t' read -r unit file line text; do
      [[ $want -le 0 ]] && break
      grep -qP "^[^\t]*\t[^\t]*\t[^\t]*\t$file\t$line\t" "$table" && continue
      for op in "${operators[@]}"; do
        local old=${op%%:*} new=${op#*:}
        if [[ $text == *"$old"* ]]; then
          printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\tunit_%s\n' "$next_id" "$unit" "$class" "$file" "$line" "$old" "$new" "$unit" >>"$table"
          next_id=$((next_id + 1))
          want=$((want - 1))
          break
        fi
      done
    done < <(grep $pattern "\t[0-9]+\t.*($control_re)" "$candidates" | shuf --random-source=<(yes "$seed"))
  done
  rm -f "$candidates"
}

apply_row() {
  local dir=$1 file=$2 line=$3 old=$4 new=$5
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
if old not in lines[line - 1]:
    sys.exit(f"{path}:{line}: '{old}' not found")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
PY
}

run() {
  local failed=0 killed=0 total=0
  mkdir -p "$work"
  while IFS=$'\t' read -r id unit class file line old new test; do
    [[ $id == id || -z $id ]] && continue
    grep -qx "$unit" "$enabled" || continue
    total=$((total + 1))
    local dir=$work/$id
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r Makefile rtl include dv scripts syn "$dir"/
    apply_row "$dir" "$file" "$line" "$old" "$new"
    if ! make -C "$dir" -s "${test}_build" >"$dir/build.log" 2>&1; then
      echo "$id $unit: mutant does not build (not a kill)"
      failed=1
      continue
    fi
    if make -C "$dir" -s "$test" >"$dir/test.log" 2>&1; then
      echo "$id $unit: SURVIVED ($file:$line '$old' -> '$new')"
      failed=1
    else
      echo "$id $unit: killed by $test"
      killed=$((killed + 1))
    fi
  done <"$table"
  echo "mutants: $killed of $total killed"
  [[ $total -gt 0 ]] || { echo "no mutant enabled" >&2; exit 1; }
  exit $failed
}

case ${1:-} in
  draw) draw "${2:-30}" "${3:-2026}" ;;
  run) run ;;
  *) echo "usage: $0 draw [count] [seed] | run" >&2; exit 2 ;;
esac
