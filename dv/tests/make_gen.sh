#!/bin/sh
set -eu
list=$1
out=$2
writer=$3
mkdir -p "$out"
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  name=${line%% *}
  args=${line#* }
  if [ "$out/$name.264" -nt "$list" ] && [ "$out/$name.264" -nt "$writer" ]; then continue; fi
  # shellcheck disable=SC2086
  "$writer" --out "$out/$name.264" $args
  # damaged streams decode with errors, their yuv is not used
  ffmpeg -nostdin -hide_banner -loglevel fatal -y -threads 1 -i "$out/$name.264" -f rawvideo -pix_fmt yuv420p "$out/$name.yuv" || true
  echo "stream $name"
done <"$list"
