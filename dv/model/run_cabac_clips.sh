#!/bin/sh
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
filter=${1:-}
out=${HV_MODEL_BUILD:-$root/build/model}
clips=$out/cabac_clips
cases=$root/dv/tests/cases
mkdir -p "$clips"
if ! command -v ffmpeg >/dev/null 2>&1; then
  echo "ffmpeg not found"
  exit 1
fi
"$here/build.sh" >/dev/null || exit 1
make -s -C "$root" build/tb/hv_streamgen || exit 1
writer=$root/build/tb/hv_streamgen
cd "$root" || exit 1

pass=0
fail=0
failed=""
report() {
  if [ "$2" = ok ]; then
    echo "PASS $1 ($3)"
    pass=$((pass + 1))
  else
    echo "FAIL $1: $3"
    fail=$((fail + 1))
    failed="$failed $1"
  fi
}

# engine self-test
if "$out/hv_cabac_selftest" >"$clips/selftest.log" 2>&1; then
  report hv_cabac_selftest ok "$(tail -1 "$clips/selftest.log")"
else
  report hv_cabac_selftest bad "$(tail -1 "$clips/selftest.log")"
fi

# counts from the summary line of hv_model -v
summary() {
  sed -n 's/^\([0-9]*\) pictures decoded, [0-9]* frames written, \([0-9]*\) macroblocks concealed, \([0-9]*\) pictures with errors$/\1 \2 \3/p' \
    "$1"
}

# pixels: the model and ffmpeg give the same yuv and neither reports an error
# inter: pixels, and the macroblock types agree with ffmpeg as well
# damage: the model reports errors, and the expected one for a stream written
# to break a rule, the concealed count is printed
run_list() {
  list=$1
  source=$2
  while IFS= read -r line; do
    case "$line" in '' | '#'*) continue ;; esac
    name=${line%% *}
    args=${line#* }
    if [ -n "$filter" ]; then
      case "$name" in *$filter*) ;; *) continue ;; esac
    fi
    f=$clips/$name
    check=pixels
    [ "$source" = ffmpeg-inter ] && check=inter
    expect=""

    # encode
    if [ "$source" = writer ]; then
      case " $args " in *" --corrupt "* | *" --truncate "* | *" --backward "* | *" --drop "*) check=damage ;; esac
      case " $args " in
        *" --mvd-overflow "*) expect="mvd out of range" ;;
        *" --invalid-ref "*) expect="ref_idx names an invalid reference" ;;
        *" --huge-levels "*) expect="more bins than the parse cycle limit" ;;
      esac
      [ -n "$expect" ] && check=damage
      # shellcheck disable=SC2086
      "$writer" --out "$f.264" $args >"$f.enc.log" 2>&1
    else
      # shellcheck disable=SC2086
      eval ffmpeg -nostdin -hide_banner -loglevel error -y $args "$f.264" >"$f.enc.log" 2>&1
    fi
    if [ $? -ne 0 ]; then
      report "$name" bad "encode failed"
      continue
    fi
    size=$(wc -c <"$f.264")

    # decode
    if ! "$out/hv_model" -v -j --mb-dump "$f.mbs" "$f.264" "$f.yuv" 2>"$f.log"; then
      report "$name" bad "hv_model failed"
      continue
    fi
    set -- $(summary "$f.log")
    if [ $# -ne 3 ]; then
      report "$name" bad "no summary from hv_model"
      continue
    fi
    pictures=$1
    concealed=$2
    errors=$3
    case $check in
      pixels | inter)
        ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$f.264" -f rawvideo -pix_fmt yuv420p "$f.ref.yuv" 2>"$f.ref.log"
        types=""
        if [ $check = inter ]; then
          ffmpeg -nostdin -hide_banner -threads 1 -debug mb_type -i "$f.264" -f null - 2>"$f.types.log"
          types=$(awk -f "$here/compare_mb_types.awk" "$f.log" "$f.mbs" "$f.types.log") || types="bad $types"
        fi
        if [ -s "$f.ref.log" ]; then
          report "$name" bad "ffmpeg: $(head -1 "$f.ref.log")"
        elif [ "$pictures" -eq 0 ] || [ "$errors" -ne 0 ] || [ "$concealed" -ne 0 ]; then
          report "$name" bad "$errors pictures with errors, $concealed macroblocks concealed"
        elif ! cmp -s "$f.yuv" "$f.ref.yuv"; then
          report "$name" bad "$(cmp "$f.yuv" "$f.ref.yuv" 2>&1 | head -1)"
        elif [ "${types%% *}" = bad ]; then
          report "$name" bad "$(echo "${types#bad }" | tr '\n' ' ')"
        elif [ -n "$types" ]; then
          report "$name" ok "$size bytes, $pictures pictures, bit-exact, $types with ffmpeg"
        else
          report "$name" ok "$size bytes, $pictures pictures, bit-exact"
        fi
        ;;
      damage)
        if [ -n "$expect" ] && ! grep -q "$expect" "$f.log"; then
          report "$name" bad "no error \"$expect\""
        elif [ "$errors" -gt 0 ]; then
          report "$name" ok "$size bytes, $pictures pictures, $errors with errors, $concealed macroblocks concealed"
        else
          report "$name" bad "damage went unnoticed"
        fi
        ;;
    esac
  done <"$list"
}

run_list "$cases/cabac_clips.txt" ffmpeg
run_list "$cases/cabac_pb_clips.txt" ffmpeg-inter
run_list "$cases/cabac_gen_streams.txt" writer

[ -n "$failed" ] && echo "failed:$failed"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 1 ]
