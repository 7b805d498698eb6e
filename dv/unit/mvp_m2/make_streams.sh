#!/bin/sh
# usage: make_streams.sh OUT_DIR LIST
# Writes OUT_DIR/NAME.m2v for every line of LIST that is missing or older than the lists.
set -u
out=$1
list=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
clips=$root/dv/tests/cases/mpeg2_clips.txt
gen=$out/hv_mpeg2_gen
mkdir -p "$out"

# the stream writer is built here, so no other target's model build runs beside this one
command -v ffmpeg >/dev/null 2>&1 || { echo "make_streams.sh: ffmpeg not found"; exit 1; }
sources="$root/dv/model/hv_mpeg2_gen.cpp $root/dv/model/hv_mpeg2_tables.cpp"
stale=0
[ -x "$gen" ] || stale=1
for src in $sources "$root/dv/model/hv_mpeg2.h"; do
  [ "$src" -nt "$gen" ] && stale=1
done
if [ $stale = 1 ]; then
  ${CXX:-g++} -std=c++17 -O2 -Wall -Wextra -Wno-unused-parameter -I"$root/dv/model" $sources -o "$gen" ||
    { echo "make_streams.sh: stream writer build failed"; exit 1; }
fi

# one clip of the clip list, encoded by ffmpeg or by the stream writer
# (sh has no local variables, so the names here are its own)
encode() {
  clip=$1
  f=$out/$clip.m2v
  if [ -s "$f" ] && [ "$f" -nt "$clips" ] && [ "$f" -nt "$list" ]; then
    return 0
  fi
  line=$(grep -v '^#' "$clips" | awk -v n="$clip" '$1 == n')
  [ -n "$line" ] || { echo "make_streams.sh: $clip is not in $clips"; return 1; }
  args=${line#* }
  args=${args#* }
  case "$args" in
    --*) eval "\"$gen\" --out \"$f.tmp\" $args" ;;
    *) eval "ffmpeg -nostdin -hide_banner -loglevel error -y $args -c:v mpeg2video -threads 9 -f mpeg2video \"$f.tmp\"" ;;
  esac || { rm -f "$f.tmp"; echo "make_streams.sh: $clip failed to encode"; return 1; }
  mv "$f.tmp" "$f"
}

status=0
grep -v '^#' "$list" | awk 'NF' | while read -r name source edit; do
  if [ -z "$source" ]; then
    encode "$name" || exit 1
  else
    encode "$source" || exit 1
    edited=$out/$name.m2v
    if [ ! -s "$edited" ] || [ "$out/$source.m2v" -nt "$edited" ] || [ "$list" -nt "$edited" ]; then
      python3 "$root/dv/model/mpeg2_edit.py" "$out/$source.m2v" "$edited" $edit ||
        { echo "make_streams.sh: $name failed to edit"; exit 1; }
    fi
  fi
done || status=1
exit $status
