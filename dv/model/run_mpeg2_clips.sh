#!/bin/sh
# usage: run_mpeg2_clips.sh [LIST [NAME_FILTER]]
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${HV_MODEL_BUILD:-$root/build/model}
clips=$out/mpeg2_clips
jobs=${HV_CLIP_JOBS:-2}
floor=45

# one clip: encode or write, decode with ffmpeg and with the model through its descriptors,
# check the features the stream must show and the psnr of every frame
run_clip() {
  line=$1
  name=${line%% *}
  rest=${line#* }
  need=${rest%% *}
  args=${rest#* }
  f=$clips/$name

  # arguments that start with an option are the stream writer's
  case "$args" in
    --*) encode="\"$out/hv_mpeg2_gen\" --out \"$f.m2v\" $args" ;;
    *) encode="ffmpeg -nostdin -hide_banner -loglevel error -y $args -c:v mpeg2video -threads 9 -f mpeg2video \"$f.m2v\"" ;;
  esac
  if ! eval "$encode"; then
    echo "FAIL $name (encode)" >"$f.result"
    return
  fi
  if ! ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$f.m2v" -f rawvideo -pix_fmt yuv420p -fps_mode passthrough \
    "$f.ref.yuv"; then
    echo "FAIL $name (ffmpeg decode)" >"$f.result"
    return
  fi
  "$out/hv_mpeg2" "$f.m2v" --descriptors --quiet --compare "$f.ref.yuv" --min-psnr $floor >"$f.log" 2>&1
  rc=$?
  summary=$(tail -1 "$f.log")
  missing=""
  for feature in $(echo "$need" | tr ',' ' '); do
    grep -q "^features:.* $feature\( \|$\)" "$f.log" || missing="$missing $feature"
  done
  if [ $rc -ne 0 ]; then
    echo "FAIL $name: $(grep -v '^features:' "$f.log" | head -3 | tr '\n' ' ')" >"$f.result"
  elif [ -n "$missing" ]; then
    echo "FAIL $name: stream lacks$missing" >"$f.result"
  elif ! echo "$summary" | grep -q "minimum psnr"; then
    echo "FAIL $name: no summary line" >"$f.result"
  else
    echo "PASS $name: ${summary#*: }" >"$f.result"
  fi
}

# one damaged stream: the concealed count must be as listed, every error reported,
# the listed rows must hold their concealment, and a stream that needs no
# concealment still matches ffmpeg on the original
run_error_case() {
  line=$1
  set -- $line
  name=$1
  source=$2
  want=$3
  rows=$4
  shift 4
  checks=""
  if [ "$rows" != "-" ]; then
    for row in $(echo "$rows" | tr ',' ' '); do
      checks="$checks --expect-row $(echo "$row" | tr ':' ' ')"
    done
    checks="$checks --row-floor $floor"
  fi
  f=$clips/error_$name
  if [ ! -r "$clips/$source.m2v" ] || [ ! -r "$clips/$source.ref.yuv" ]; then
    echo "FAIL error case $name: clip $source was not made" >"$f.result"
    return
  fi
  if ! python3 "$here/mpeg2_edit.py" "$clips/$source.m2v" "$f.m2v" "$@"; then
    echo "FAIL error case $name (edit)" >"$f.result"
    return
  fi
  limit=0
  [ "$want" = 0 ] && limit=$floor
  "$out/hv_mpeg2" "$f.m2v" --descriptors --quiet --allow-errors --compare "$clips/$source.ref.yuv" --min-psnr $limit \
    $checks >"$f.log" 2>&1
  rc=$?
  summary=$(tail -1 "$f.log")
  concealed=$(echo "$summary" | sed -n 's/.* \([0-9][0-9]*\) concealed macroblocks.*/\1/p')
  low=${want%-*}
  high=${want#*-}
  if [ $rc -ne 0 ] || [ -z "$concealed" ]; then
    echo "FAIL error case $name: $(grep -v '^features:' "$f.log" | head -3 | tr '\n' ' ')" >"$f.result"
  elif [ "$concealed" -lt "$low" ] || [ "$concealed" -gt "$high" ]; then
    echo "FAIL error case $name: $concealed concealed macroblocks, expected $want" >"$f.result"
  elif ! grep -q '^  ' "$f.log"; then
    echo "FAIL error case $name: no error reported" >"$f.result"
  else
    echo "PASS error case $name: $concealed concealed, $(grep -c '^  ' "$f.log") errors, $(grep -c ' row .* against ' "$f.log") rows checked, ${summary##*, }" >"$f.result"
  fi
}

if [ "${1:-}" = "--error-case" ]; then
  run_error_case "$2"
  exit 0
fi
if [ "${1:-}" = "--clip" ]; then
  run_clip "$2"
  exit 0
fi

list=${1:-$root/dv/tests/cases/mpeg2_clips.txt}
case "$list" in /*) ;; *) list=$(pwd)/$list ;; esac
filter=${2:-}
mkdir -p "$clips"
if ! command -v ffmpeg >/dev/null 2>&1; then
  echo "ffmpeg not found"
  exit 1
fi
if [ ! -r "$list" ]; then
  echo "cannot read $list"
  exit 1
fi
"$here/build.sh" >/dev/null || exit 1
"$out/hv_mpeg2_selftest" || exit 1

lines=$(grep -v '^#' "$list" | grep -v '^ *$')
if [ -n "$filter" ]; then
  lines=$(echo "$lines" | awk -v f="$filter" 'index($1, f)')
fi
for name in $(echo "$lines" | awk '{ print $1 }'); do rm -f "$clips/$name.result"; done

if [ -n "$lines" ]; then
  echo "$lines" | while IFS= read -r line; do printf '%s\0' "$line"; done |
    xargs -0 -P "$jobs" -n 1 sh "$here/run_mpeg2_clips.sh" --clip
fi

# the error cases of the companion list, by the same name filter
errors=$(dirname "$list")/mpeg2_error_cases.txt
cases=""
if [ -r "$errors" ]; then
  cases=$(grep -v '^#' "$errors" | grep -v '^ *$')
  if [ -n "$filter" ]; then
    cases=$(echo "$cases" | awk -v f="$filter" 'index($1, f)')
  fi
fi
for name in $(echo "$cases" | awk '{ print $1 }'); do rm -f "$clips/error_$name.result"; done
if [ -n "$cases" ]; then
  echo "$cases" | while IFS= read -r line; do printf '%s\0' "$line"; done |
    xargs -0 -P "$jobs" -n 1 sh "$here/run_mpeg2_clips.sh" --error-case
fi

pass=0
fail=0
for result in $(echo "$lines" | awk '{ print $1 }') $(echo "$cases" | awk 'NF { print "error_" $1 }'); do
  if [ -r "$clips/$result.result" ]; then
    cat "$clips/$result.result"
    case "$(cat "$clips/$result.result")" in PASS*) pass=$((pass + 1)) ;; *) fail=$((fail + 1)) ;; esac
  else
    echo "FAIL $result (no result)"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
