#!/bin/sh
# encodes every line of the given stream lists into $1. ffmpeg clips already
# there are kept, and writer streams are written again, because the writer changes.
set -u
out=$1
shift
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$out"
writer=$out/hv_fieldgen
${CXX:-g++} -std=c++17 -O2 -I"$root/dv/model" "$root/dv/tb/hv_fieldgen.cpp" "$root/dv/model/hv_tables.cpp" \
  "$root/dv/model/hv_cabac.cpp" "$root/dv/model/hv_syntax.cpp" -o "$writer" || exit 1
cd "$root" || exit 1
# lines that rewrite an earlier stream name it under $clips
clips=$out
status=0
for list in "$@"; do
  while IFS= read -r line; do
    case "$line" in '' | '#'*) continue ;; esac
    name=${line%% *}
    args=${line#* }
    f=$out/$name.264
    case "$args" in
      --*) eval "\"$writer\" --out \"$f\" $args" >/dev/null || { echo "encode of $name failed"; rm -f "$f"; status=1; } ;;
      *)
        [ -s "$f" ] && continue
        command -v ffmpeg >/dev/null 2>&1 || { echo "ffmpeg not found for $name"; status=1; continue; }
        eval "ffmpeg -nostdin -hide_banner -loglevel error -y $args \"$f\"" || { echo "encode of $name failed"; rm -f "$f"; status=1; }
        ;;
    esac
  done <"$list"
done
exit $status
