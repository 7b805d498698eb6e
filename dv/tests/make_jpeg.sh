#!/bin/sh
# usage: make_jpeg.sh <list> <folder>
set -eu
list=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
for tool in ffmpeg cjpeg djpeg python3; do
  command -v "$tool" >/dev/null || { echo "FAIL make_jpeg: $tool is missing" >&2; exit 1; }
done

# corrupted pictures come after the clean ones they are made from
for pass in clean corrupt; do
  while IFS= read -r line; do
    case "$line" in '' | '#'*) continue ;; esac
    set -f
    # shellcheck disable=SC2086
    set -- $line
    set +f
    name=$1
    encoder=$2
    case "$pass:$encoder" in clean:corrupt | corrupt:ffmpeg | corrupt:cjpeg | corrupt:write) continue ;; esac
    if [ "$encoder" = corrupt ]; then
      clean=$3
      if [ "$out/$name.args" -nt "$list" ] && [ "$out/$name.args" -nt "$out/$clean.jpg" ]; then continue; fi
      python3 "$here/jpeg_corrupt.py" "$out/$clean.jpg" "$out/$name.jpg" "$4" "$5" "$6" >"$out/$name.args"
      case "$4" in
        fill-*)
          # fill bytes change no sample, so ffmpeg must decode the picture exactly as the clean one
          ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$out/$name.jpg" -f rawvideo "$out/$name.yuv"
          cmp -s "$out/$name.yuv" "$out/$clean.yuv" || {
            echo "FAIL make_jpeg: ffmpeg decodes $name otherwise than $clean" >&2
            exit 1
          }
          ;;
      esac
      echo "jpeg $name"
      continue
    fi
    source=$3
    size=$4
    pictures=$5
    shift 5
    options=
    for word in "$@"; do
      [ "$word" = -- ] && break
      options="$options $word"
    done
    case "$source" in
      *,*) lavfi="${source%%,*}=s=$size,${source#*,}" ;;
      *) lavfi="$source=s=$size" ;;
    esac
    case "$encoder" in
      ffmpeg) file=$out/$name.mjpg ;;
      cjpeg | write) file=$out/$name.jpg ;;
      *) echo "FAIL make_jpeg: unknown encoder $encoder in $name" >&2; exit 1 ;;
    esac
    if [ "$out/$name.yuv" -nt "$list" ] && [ -s "$out/$name.yuv" ]; then continue; fi
    if [ "$encoder" = ffmpeg ]; then
      # shellcheck disable=SC2086
      ffmpeg -nostdin -hide_banner -loglevel error -y -f lavfi -i "$lavfi" -frames:v "$pictures" -c:v mjpeg \
        $options -f mjpeg "$file"
    elif [ "$encoder" = write ]; then
      # shellcheck disable=SC2086
      python3 "$here/jpeg_write.py" "$file" "$size" $options
      djpeg -nosmooth -outfile "$out/$name.pnm" "$file"
    else
      ffmpeg -nostdin -hide_banner -loglevel error -y -f lavfi -i "$lavfi" -frames:v 1 -pix_fmt rgb24 "$out/$name.ppm"
      # shellcheck disable=SC2086
      cjpeg $options -outfile "$file" "$out/$name.ppm"
      rm -f "$out/$name.ppm"
      djpeg -nosmooth -outfile "$out/$name.pnm" "$file"
    fi
    # decoded at the picture's own sampling, which is the decoder's pixel format
    ffmpeg -nostdin -hide_banner -loglevel error -y -threads 1 -i "$file" -f rawvideo "$out/$name.yuv"
    echo "jpeg $name"
  done <"$list"
done
