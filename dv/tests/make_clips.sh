#!/bin/sh
set -eu
list=$1
out=$2
shift 2
mkdir -p "$out"
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  name=${line%% *}
  args=${line#* }
  if [ $# -gt 0 ]; then
    want=0
    for n in "$@"; do [ "$n" = "$name" ] && want=1; done
    [ $want -eq 1 ] || continue
  fi
  if [ "$out/$name.yuv" -nt "$list" ] && [ -s "$out/$name.yuv" ]; then continue; fi
  # shellcheck disable=SC2086
  eval ffmpeg -nostdin -hide_banner -loglevel error -y $args "$out/$name.264"
  ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$out/$name.264" -f rawvideo -pix_fmt yuv420p "$out/$name.yuv"
  echo "clip $name"
done <"$list"
