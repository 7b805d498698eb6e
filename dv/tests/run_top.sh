#!/bin/bash
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
list=$root/dv/tests/top_tests.txt
known=$root/dv/tests/known_failures.txt
clips=$root/build/clips
logs=${HV_TEST_LOGS:-$root/build/tb/logs}
quick=0
perf=0
jobs=${HV_TEST_JOBS:-2}
names=()
while [ $# -gt 0 ]; do
  case "$1" in
    --quick) quick=1 ;;
    --perf) perf=1 ;;
    --jobs) jobs=$2; shift ;;
    --list) list=$2; shift ;;
    *) names+=("$1") ;;
  esac
  shift
done
mkdir -p "$logs"

# the stream file of a clip: H.264, JPEG as an MJPEG file or a single picture, or MPEG-2
clip_file() {
  local ext
  for ext in 264 mjpg jpg m2v; do
    if [ -e "$clips/$1.$ext" ]; then echo "$clips/$1.$ext"; return; fi
  done
  echo "$clips/$1.264"
}

# expands @clip (checked against its ffmpeg yuv) and %clip (not checked) in the arguments
expand() {
  local out=() arg sid clip
  for arg in "$@"; do
    case "$arg" in
      *:@*)
        sid=${arg%%:@*}; clip=${arg#*:@}
        out+=("$sid:$(clip_file "$clip")" --check "$sid:$clips/$clip.yuv") ;;
      *:%*)
        sid=${arg%%:%*}; clip=${arg#*:%}
        out+=("$sid:$(clip_file "$clip")") ;;
      *) out+=("$arg") ;;
    esac
  done
  printf '%s\n' "${out[@]}"
}

run_case() {
  local name=$1 tags=$2
  shift 2
  # HV_OBJ_FULL and HV_OBJ_AVC name the simulator folders, as in make
  local sim=${HV_OBJ_FULL:-$root/obj_full}/hv_sim
  case ",$tags," in *,avc,*) sim=${HV_OBJ_AVC:-$root/obj_avc}/hv_sim ;; esac
  local args=()
  mapfile -t args < <(expand "$@")
  local start=$SECONDS limit=900
  case ",$tags," in *,long,*) limit=3600 ;; esac
  if [ ! -x "$sim" ]; then
    echo "simulator $sim not built" >"$logs/$name.log"
    echo "$name 1 0" >"$logs/$name.rc"
    return
  fi
  (cd "$root" && timeout $limit "$sim" "${args[@]}" +verilator+rand+reset+2) >"$logs/$name.log" 2>&1
  local rc=$?
  # user and system time of the case's own children, in whole seconds
  local cpu
  times >"$logs/$name.times"
  cpu=$(awk 'NR == 2 { split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' \
    "$logs/$name.times")
  echo "$name $rc $((SECONDS - start)) $cpu" >"$logs/$name.rc"
}

cases=()
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  read -r name tags rest <<<"$line"
  if [ ${#names[@]} -gt 0 ]; then
    hit=0
    for n in "${names[@]}"; do [ "$n" = "$name" ] && hit=1; done
    [ $hit -eq 1 ] || continue
  elif [ $perf -eq 1 ]; then
    case ",$tags," in *,perf,*) ;; *) continue ;; esac
  else
    # the full-length target clips run only under --perf
    case ",$tags," in *,perf,*) continue ;; esac
    if [ $quick -eq 1 ]; then
      case ",$tags," in *,quick,*) ;; *) continue ;; esac
    fi
  fi
  cases+=("$line")
done <"$list"

# Long cases start first, then the others by the bytes of decoded pictures in
# their clips, which follow their simulation time, so no large case starts late
# and sets the end of the run.
weight() {
  local tags=$1 arg clip bytes total=0
  shift
  case ",$tags," in *,long,*) total=$((1 << 40)) ;; esac
  for arg in "$@"; do
    case "$arg" in
      *:@* | *:%*) clip=${arg#*:[@%]} ;;
      *) continue ;;
    esac
    bytes=$(stat -c %s "$clips/$clip.yuv" 2>/dev/null || stat -c %s "$clips/$clip.264" 2>/dev/null || echo 0)
    total=$((total + bytes))
  done
  echo "$total"
}

ordered=()
mapfile -t ordered < <(
  for index in "${!cases[@]}"; do
    read -r name tags rest <<<"${cases[$index]}"
    # shellcheck disable=SC2086
    printf '%s %s\n' "$(weight "$tags" $rest)" "$index"
  done | sort -s -k1,1nr | while read -r _ index; do printf '%s\n' "${cases[$index]}"; done
)

running=0
for line in "${ordered[@]}"; do
  read -r name tags rest <<<"$line"
  rm -f "$logs/$name.rc"
  # shellcheck disable=SC2086
  run_case "$name" "$tags" $rest &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

pass=0
fail=0
known_fail=0
cpu_total=0
for line in "${cases[@]}"; do
  read -r name tags rest <<<"$line"
  read -r _ rc secs cpu <"$logs/$name.rc"
  cpu_total=$((cpu_total + ${cpu:-0}))
  # an xfail case checks that the testbench itself catches a planted error
  case ",$tags," in
    *,xfail,*)
      if [ "$rc" != 0 ] && grep -q '^RESULT FAIL' "$logs/$name.log"; then rc=0; else rc=1; fi ;;
  esac
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  first=$(grep -m1 -E '^RESULT|^FAIL|^MISMATCH' "$logs/$name.log" | cut -c1-220)
  if [ "$rc" = 0 ]; then
    pass=$((pass + 1))
    if [ -n "$reason" ]; then
      echo "PASS  $name (${secs}s, cpu ${cpu:-0}s), listed as a known failure: remove it from the list"
    else
      echo "PASS  $name (${secs}s, cpu ${cpu:-0}s)"
    fi
  elif [ -n "$reason" ]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN $name (${secs}s, cpu ${cpu:-0}s): $reason"
    echo "      $first"
  else
    fail=$((fail + 1))
    echo "FAIL  $name (${secs}s, cpu ${cpu:-0}s): $first"
  fi
done
echo "known failures: $known_fail"
echo "simulation CPU time: $cpu_total s"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
