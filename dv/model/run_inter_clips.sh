#!/bin/sh
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
list=${1:-$root/dv/tests/cases/inter_clips.txt}
case "$list" in /*) ;; *) list=$(pwd)/$list ;; esac
filter=${2:-}
out=${HV_MODEL_BUILD:-$root/build/model}
clips=$out/clips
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
writer=$out/hv_streamgen
${CXX:-g++} -std=c++17 -O2 -Idv/model dv/tb/hv_streamgen.cpp dv/model/hv_tables.cpp dv/model/hv_cabac.cpp -o "$writer" || exit 1

# output frame and macroblock of the first differing byte of two yuv420p files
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
    echo "frame $frame luma ($x,$y) macroblock ($((x / 16)),$((y / 16)))"
  else
    k=$(((k - w * h) % (cw * ch)))
    x=$((k % cw))
    y=$((k / cw))
    echo "frame $frame chroma ($x,$y) macroblock ($((x / 8)),$((y / 8)))"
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

  # encode, lines of stream writer arguments start with an option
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

  # decode and compare
  ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$f.264" -f rawvideo -pix_fmt yuv420p "$f.ref.yuv"
  "$out/hv_model" -j "$f.264" "$f.yuv" 2>"$f.log"
  size=$(wc -c <"$f.264")
  same=0
  if [ -s "$f.ref.yuv" ] && cmp -s "$f.yuv" "$f.ref.yuv"; then
    same=1
  elif grep -q " chroma=0 " "$f.log" && [ -s "$f.ref.yuv" ] && [ "$(wc -c <"$f.yuv")" -eq "$(wc -c <"$f.ref.yuv")" ]; then
    # ffmpeg predicts the chroma of a 4:0:0 stream with stale weights, so only luma is compared
    dims=$(ffprobe -v error -select_streams v:0 -show_entries stream=width,height -of csv=p=0 "$f.264")
    w=${dims%,*}
    h=${dims#*,}
    frame_bytes=$((w * h + 2 * ((w + 1) / 2) * ((h + 1) / 2)))
    frames=$(($(wc -c <"$f.yuv") / frame_bytes))
    same=1
    k=0
    while [ $k -lt $frames ]; do
      cmp -s -i $((k * frame_bytes)) -n $((w * h)) "$f.yuv" "$f.ref.yuv" || same=0
      k=$((k + 1))
    done
  fi
  if [ $same -eq 1 ]; then
    echo "PASS $name ($size bytes)"
    pass=$((pass + 1))
  else
    echo "FAIL $name ($size bytes): $(first_difference "$f.yuv" "$f.ref.yuv" "$f.264")"
    fail=$((fail + 1))
    failed="$failed $name"
  fi
done <"$list"

[ -n "$failed" ] && echo "failed:$failed"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
