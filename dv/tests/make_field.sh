#!/bin/sh
set -eu
list=$1
out=$2
writer=$3
shift 3
mkdir -p "$out"

# --add-weights lines name an earlier clip of the list as $clips/NAME.264
clips=$out
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  name=${line%% *}
  args=${line#* }
  if [ $# -gt 0 ]; then
    want=0
    for n in "$@"; do [ "$n" = "$name" ] && want=1; done
    [ $want -eq 1 ] || continue
  fi
  if [ -s "$out/$name.yuv" ] && [ "$out/$name.yuv" -nt "$list" ] && [ "$out/$name.yuv" -nt "$writer" ]; then continue; fi

  # lines of the field-picture writer start with an option, the others are ffmpeg arguments
  case "$args" in
    --*) eval "\"$writer\" --out \"$out/$name.264\" $args" ;;
    *) eval "ffmpeg -nostdin -hide_banner -loglevel error -y $args \"$out/$name.264\"" ;;
  esac
  ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$out/$name.264" -f rawvideo -pix_fmt yuv420p "$out/$name.yuv"
  echo "stream $name"
done <"$list"
