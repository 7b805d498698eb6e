#!/bin/bash
# usage: run_jpeg_model.sh <model> <list> <folder>
set -u
model=$1
list=$2
clips=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
known=$root/dv/tests/known_failures.txt
logs=$clips/model_logs
mkdir -p "$logs"
[ -x "$model" ] || { echo "FAIL model check: $model is not built"; exit 1; }

pass=0
fail=0
known_fail=0
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  read -r name encoder _ damage _ <<<"$line"
  case "$encoder" in
    corrupt)
      file=$clips/$name.jpg
      args=$(cat "$clips/$name.args" 2>/dev/null) || args="--missing-expectation"
      case "$damage" in fill-*) args="$args --yuv $clips/$name.yuv" ;; esac ;;
    ffmpeg)
      file=$clips/$name.mjpg
      args="--yuv $clips/$name.yuv --status ok --concealed 0" ;;
    *)
      file=$clips/$name.jpg
      args="--yuv $clips/$name.yuv --pnm $clips/$name.pnm --status ok --concealed 0" ;;
  esac
  case "$line" in *' -- '*) args="$args ${line#* -- }" ;; esac
  case_name=model_$name
  # shellcheck disable=SC2086
  "$model" "$file" $args >"$logs/$name.log" 2>&1
  rc=$?
  grep -q '^RESULT PASS' "$logs/$name.log" || rc=1
  reason=$(awk -v n="$case_name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known")
  first=$(grep -m1 -E '^FAIL|^error' "$logs/$name.log" | cut -c1-200)
  if [ $rc -eq 0 ]; then
    pass=$((pass + 1))
    summary=$(grep -E 'lowest PSNR|djpeg PSNR|concealed [0-9]+ status' "$logs/$name.log" | sed 's/^picture 0 //' | paste -sd ';' -)
    if [ -n "$reason" ]; then
      echo "PASS  $case_name ($summary), listed as a known failure: remove it from the list"
    else
      echo "PASS  $case_name ($summary)"
    fi
  elif [ -n "$reason" ]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN $case_name: $reason"
    echo "      $first"
  else
    fail=$((fail + 1))
    echo "FAIL  $case_name: $first"
  fi
done <"$list"
echo "known failures: $known_fail"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
