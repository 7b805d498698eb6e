#!/bin/sh
# usage: make_mpeg2.sh <list> <folder> <hv_mpeg2_gen>
set -eu
list=$1
out=$2
gen=$3
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
for tool in ffmpeg python3 "$gen"; do
  command -v "$tool" >/dev/null || { echo "FAIL make_mpeg2: $tool is missing" >&2; exit 1; }
done

# damaged streams come after the clean ones they are made from
for pass in clean edit; do
  while IFS= read -r line; do
    case "$line" in '' | '#'*) continue ;; esac
    set -f
    # shellcheck disable=SC2086
    set -- $line
    set +f
    name=$1
    maker=$2
    shift 2
    case "$pass:$maker" in clean:edit | edit:ffmpeg | edit:gen) continue ;; esac
    file=$out/$name.m2v
    if [ "$maker" = edit ]; then
      clean=$1
      shift
      if [ -s "$file" ] && [ "$file" -nt "$list" ] && [ "$file" -nt "$out/$clean.m2v" ]; then continue; fi
      python3 "$here/../model/mpeg2_edit.py" "$out/$clean.m2v" "$file" "$@"
      echo "mpeg2 $name"
      continue
    fi
    if [ -s "$out/$name.yuv" ] && [ "$out/$name.yuv" -nt "$list" ] && [ "$out/$name.yuv" -nt "$gen" ]; then continue; fi
    case "$maker" in
      ffmpeg)
        source=$1
        size=$2
        frames=$3
        shift 3
        case "$source" in
          *,*) lavfi="${source%%,*}=s=$size:rate=25,${source#*,}" ;;
          *) lavfi="$source=s=$size:rate=25" ;;
        esac
        ffmpeg -nostdin -hide_banner -loglevel error -y -f lavfi -i "$lavfi" -frames:v "$frames" -c:v mpeg2video -threads 9 "$@" \
          -f mpeg2video "$file" ;;
      gen) "$gen" --out "$file" "$@" >/dev/null ;;
      *) echo "FAIL make_mpeg2: unknown maker $maker in $name" >&2; exit 1 ;;
    esac
    # every frame in display order, as the harness compares them. For the
    # 4096-wide clip ffmpeg reports a picture size of 0x48 from the sequence
    # header, whose width field wraps, and then decodes it with the size of
    # the sequence extension.
    ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$file" -f rawvideo -pix_fmt yuv420p -fps_mode passthrough \
      "$out/$name.yuv"
    echo "mpeg2 $name"
  done <"$list"
done
