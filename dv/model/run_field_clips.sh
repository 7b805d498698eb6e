#!/bin/sh
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
list=${1:-$root/dv/tests/cases/mbaff_clips.txt}
case "$list" in /*) ;; *) list=$(pwd)/$list ;; esac
filter=${2:-}
out=${HV_MODEL_BUILD:-$root/build/model}
clips=$out/field_clips
mkdir -p "$clips"
for tool in ffmpeg ffprobe; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "$tool not found"
    exit 1
  fi
done
if [ ! -r "$list" ]; then
  echo "cannot read $list"
  exit 1
fi
"$here/build.sh" >/dev/null || exit 1
cd "$root" || exit 1
writer=$out/hv_fieldgen
${CXX:-g++} -std=c++17 -O2 -Idv/model dv/tb/hv_fieldgen.cpp dv/model/hv_tables.cpp dv/model/hv_cabac.cpp dv/model/hv_syntax.cpp \
  -o "$writer" || exit 1

# output frame, macroblock pair and row parity of the first differing byte
first_difference() {
  byte=$(cmp "$1" "$2" 2>/dev/null | sed -n 's/.* byte \([0-9]*\).*/\1/p')
  if [ -z "$byte" ]; then
    echo "$(cmp "$1" "$2" 2>&1 | head -1)"
    return
  fi
  size=$(ffprobe -v error -select_streams v:0 -show_entries stream=width,height -of csv=p=0 "$3")
  w=${size%,*}
  h=${size#*,}
  cw=$(((w + 1) / 2))
  ch=$(((h + 1) / 2))
  offset=$((byte - 1))
  frame_bytes=$((w * h + 2 * cw * ch))
  frame=$((offset / frame_bytes))
  k=$((offset % frame_bytes))
  if [ $k -lt $((w * h)) ]; then
    x=$((k % w))
    y=$((k / w))
    echo "frame $frame luma ($x,$y) pair ($((x / 16)),$((y / 32))) row $((y % 32))"
  else
    k=$(((k - w * h) % (cw * ch)))
    x=$((k % cw))
    y=$((k / cw))
    echo "frame $frame chroma ($x,$y) pair ($((x / 8)),$((y / 16))) row $((y % 16))"
  fi
}

pass=0
fail=0
failed=""
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  name=${line%% *}
  args=${line#* }
  if [ -n "$filter" ]; then
    case "$name" in *$filter*) ;; *) continue ;; esac
  fi
  f=$clips/$name

  # lines of the field-picture writer start with an option
  case "$args" in
    --*) encode="\"$writer\" --out \"$f.264\" $args" ;;
    *) encode="ffmpeg -nostdin -hide_banner -loglevel error -y $args \"$f.264\"" ;;
  esac
  if ! eval "$encode"; then
    echo "FAIL $name (encode)"
    fail=$((fail + 1))
    failed="$failed $name"
    continue
  fi

  # ffmpeg must decode the stream without a complaint
  ffmpeg -nostdin -hide_banner -loglevel warning -y -threads 1 -i "$f.264" -f rawvideo -pix_fmt yuv420p "$f.ref.yuv" 2>"$f.ffmpeg.log"
  "$out/hv_model" -v --hw-view "$f.264" "$f.yuv" >"$f.log" 2>&1
  size=$(wc -c <"$f.264")
  errors=$(sed -n 's/.* \([0-9]*\) pictures with errors/\1/p' "$f.log")
  if [ -s "$f.ref.yuv" ] && [ ! -s "$f.ffmpeg.log" ] && cmp -s "$f.yuv" "$f.ref.yuv" && [ "${errors:-1}" -eq 0 ]; then
    echo "PASS $name ($size bytes)"
    pass=$((pass + 1))
  else
    echo "FAIL $name ($size bytes, ${errors:-?} pictures with errors): $(first_difference "$f.yuv" "$f.ref.yuv" "$f.264")"
    fail=$((fail + 1))
    failed="$failed $name"
  fi
done <"$list"

[ -n "$failed" ] && echo "failed:$failed"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
