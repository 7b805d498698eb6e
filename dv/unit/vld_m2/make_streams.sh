#!/bin/sh
# usage: make_streams.sh LIST DIR GEN
set -eu
list=$1
dir=$2
gen=$3
mkdir -p "$dir"
grep -v '^#' "$list" | grep -v '^ *$' | while IFS= read -r line; do
  name=${line%% *}
  args=${line#* }
  out=$dir/$name.m2v
  case "$args" in
    --*) eval "\"$gen\" --out \"$out\" $args" ;;
    *) eval "ffmpeg -nostdin -hide_banner -loglevel error -y $args -c:v mpeg2video -threads 9 -f mpeg2video \"$out\"" ;;
  esac
done
