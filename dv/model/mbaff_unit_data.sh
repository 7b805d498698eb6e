#!/bin/sh
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${HV_MODEL_BUILD:-$root/build/model}
if [ $# -lt 2 ]; then
  echo "usage: $0 outdir clip..."
  exit 2
fi
dest=$1
shift
mkdir -p "$dest"
for tool in ffmpeg; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "$tool not found"
    exit 1
  fi
done
"$here/build.sh" >/dev/null || exit 1
cd "$root" || exit 1
writer=$out/hv_fieldgen
if [ ! -x "$writer" ] || [ dv/tb/hv_fieldgen.cpp -nt "$writer" ]; then
  ${CXX:-g++} -std=c++17 -O2 -Idv/model dv/tb/hv_fieldgen.cpp dv/model/hv_tables.cpp dv/model/hv_cabac.cpp \
    dv/model/hv_syntax.cpp -o "$writer" || exit 1
fi

status=0
for name in "$@"; do
  line=$(grep -h "^$name " dv/tests/cases/mbaff_clips.txt dv/tests/cases/field_clips.txt \
    dv/unit/ipred/mbaff_unit_clips.txt | head -1)
  if [ -z "$line" ]; then
    echo "FAIL $name (not in the clip lists)"
    status=1
    continue
  fi
  args=${line#* }
  f=$dest/$name
  case "$args" in
    --*) encode="\"$writer\" --out \"$f.264\" $args" ;;
    *) encode="ffmpeg -nostdin -hide_banner -loglevel error -y $args \"$f.264\"" ;;
  esac
  rm -f "$f.mbdata"
  if ! eval "$encode"; then
    echo "FAIL $name (encode)"
    status=1
    continue
  fi
  ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$f.264" -f rawvideo -pix_fmt yuv420p "$f.ref.yuv" || status=1
  "$out/hv_model" --hw-view --mb-data "$f.mbdata.tmp" "$f.264" "$f.yuv" >"$f.log" 2>&1

  # the data is kept only when the model decodes the clip exactly as ffmpeg does
  if [ -s "$f.ref.yuv" ] && cmp -s "$f.yuv" "$f.ref.yuv"; then
    mv "$f.mbdata.tmp" "$f.mbdata"
    echo "PASS $name"
  else
    echo "FAIL $name (model output differs from ffmpeg)"
    status=1
  fi
done
exit $status
