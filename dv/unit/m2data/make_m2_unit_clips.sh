#!/bin/sh
# usage: make_m2_unit_clips.sh OUTDIR
# writes OUTDIR/NAME.m2v for every stream of m2_unit_clips.txt, then OUTDIR/args with the bench arguments
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
model=${HV_MODEL_BUILD:-$root/build/model}
if [ $# -ne 1 ]; then
  echo "usage: $0 outdir"
  exit 2
fi
dest=$1
mkdir -p "$dest"
if ! command -v ffmpeg >/dev/null 2>&1; then
  echo "ffmpeg not found"
  exit 1
fi
"$root/dv/model/build.sh" >/dev/null || exit 1
clips=$root/dv/tests/cases/mpeg2_clips.txt
errors=$root/dv/tests/cases/mpeg2_error_cases.txt

# one clip of the model's list, by name
encode() {
  clip=$1
  line=$(grep "^$clip " "$clips" | head -1)
  if [ -z "$line" ]; then
    echo "FAIL $clip (not in $clips)"
    return 1
  fi
  rest=${line#* }
  args=${rest#* }
  case "$args" in
    --*) eval "\"$model/hv_mpeg2_gen\" --out \"$dest/$clip.m2v\" $args" ;;
    *) eval "ffmpeg -nostdin -hide_banner -loglevel error -y $args -c:v mpeg2video -threads 9 -f mpeg2video \"$dest/$clip.m2v\"" ;;
  esac
}

status=0
rm -f "$dest/args" "$dest/args.tmp"
grep -v '^#' "$here/m2_unit_clips.txt" | grep -v '^ *$' | while read -r name pictures; do
  edit=$(grep "^$name " "$errors" | head -1)
  if [ -n "$edit" ]; then
    set -- $edit
    source=$2
    shift 4
    if [ ! -r "$dest/$source.m2v" ]; then
      encode "$source" || exit 1
    fi
    python3 "$root/dv/model/mpeg2_edit.py" "$dest/$source.m2v" "$dest/$name.m2v" "$@" || exit 1
  else
    encode "$name" || exit 1
  fi
  echo "+m2v=$dest/$name.m2v:$pictures" >>"$dest/args.tmp"
done || status=1
[ $status -eq 0 ] && mv "$dest/args.tmp" "$dest/args"
exit $status
