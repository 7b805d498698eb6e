#!/bin/sh
set -eu
list=$1
out=$2
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  set -- $line
  name=$1
  shift
  : >"$out/$name.264"
  : >"$out/$name.yuv"
  for clip in "$@"; do
    cat "$out/$clip.264" >>"$out/$name.264"
    cat "$out/$clip.yuv" >>"$out/$name.yuv"
  done
  echo "stream $name"
done <"$list"
