#!/bin/sh
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
list=${1:-$root/dv/tests/cases/model_intra_clips.txt}
case "$list" in /*) ;; *) list=$(pwd)/$list ;; esac
filter=${2:-}
out=${HV_MODEL_BUILD:-$root/build/model}
clips=$out/clips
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
cd "$root" || exit 1

pass=0
fail=0
failed=""
while IFS= read -r line; do
  case "$line" in ''|'#'*) continue ;; esac
  name=${line%% *}
  args=${line#* }
  if [ -n "$filter" ]; then
    case "$name" in *$filter*) ;; *) continue ;; esac
  fi
  f=$clips/$name

  # encode
  gen_ok=1
  case "$args" in
    @hv_gen_pcm*)
      # shellcheck disable=SC2086
      set -- $args
      "$out/hv_gen_pcm" "$clips/$2.264" "$f.264" "$3" "$4" ${5:-} || gen_ok=0 ;;
    *)
      eval ffmpeg -nostdin -hide_banner -loglevel error -y $args "$f.264" || gen_ok=0 ;;
  esac
  if [ "$gen_ok" -eq 0 ]; then
    echo "FAIL $name (encode)"
    fail=$((fail + 1)); failed="$failed $name"; continue
  fi

  # decode and compare
  ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$f.264" -f rawvideo -pix_fmt yuv420p "$f.ref.yuv"
  "$out/hv_model" "$f.264" "$f.yuv" 2>"$f.log"
  size=$(wc -c <"$f.264")
  if cmp -s "$f.yuv" "$f.ref.yuv"; then
    echo "PASS $name ($size bytes)"
    pass=$((pass + 1))
  else
    echo "FAIL $name ($size bytes): $(cmp "$f.yuv" "$f.ref.yuv" 2>&1 | head -1)"
    fail=$((fail + 1)); failed="$failed $name"
  fi
done <"$list"

[ -n "$failed" ] && echo "failed:$failed"
echo "$pass passed, $fail failed"
# a list or filter that selects no clip is a failure too
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
