# Compares the macroblock types of hv_model with those that ffmpeg prints
# with -debug mb_type, picture by picture in output order. Arguments: the
# stderr of hv_model -v -j, its --mb-dump file and the stderr of ffmpeg.
# ffmpeg's second character gives the partition, which for direct
# macroblocks follows the derived motion and is not compared.
function model_code(kind, t) {
  if (kind == "I4x4" || kind == "I8x8") return "i "
  if (kind == "I16x16") return "I "
  if (kind == "IPCM") return "P "
  if (kind == "PSkip") return "S "
  if (kind == "BSkip") return "d?"
  if (kind == "P") return ">" substr(" -|+", t + 1, 1)
  if (kind == "B") {
    if (t == 0) return "D?"
    if (t <= 3) return substr("><X", t, 1) " "
    if (t == 22) return "X+"
    return (t <= 5 ? ">" : t <= 7 ? "<" : "X") (t % 2 ? "|" : "-")
  }
  return "??"
}
FNR == 1 { file++ }
file == 1 && /^pic seq=/ {
  s = $2; sub(/^seq=/, "", s)
  for (i = 1; i <= NF; i++) if ($i ~ /^poc=/) { p = $i; sub(/^poc=/, "", p); sub(/\(.*/, "", p) }
  split($4, wh, "x"); width[s] = wh[1]; seq_of_poc[p] = s
}
file == 1 && /^output dpb/ { order[outputs++] = seq_of_poc[$5] }
file == 2 && /^picture / { pic = $2 }
file == 2 && /^mb / {
  t = ""
  for (i = 7; i <= NF; i++) if ($i == "type") { t = $(i + 1); break }
  code[pic] = code[pic] model_code($6, t)
}
# the decoder instance that prints the last picture is the one of the real run
file == 3 {
  line = $0
  if (line !~ /^\[h264 @ 0x[0-9a-f]+\] /) next
  inst = substr(line, 9, index(line, "]") - 9)
  sub(/^\[h264 @ 0x[0-9a-f]+\] /, "", line)
  if (line ~ /^New frame, type:/) { frames[inst]++; header = 1; last = inst; next }
  if (header) { header = 0; next }
  if (line !~ /^ *[0-9]+ /) next
  n = frames[inst]
  w = width[order[n - 1]]
  sub(/^ *[0-9]+ /, "", line)
  while (length(line) < 3 * w) line = line " "
  for (i = 0; i < w; i++) ff[inst, n] = ff[inst, n] substr(line, 3 * i + 1, 2)
}
END {
  bad = 0
  if (frames[last] != outputs) {
    print "ffmpeg shows " frames[last] " pictures, the model outputs " outputs
    exit 1
  }
  for (k = 0; k < outputs; k++) {
    m = code[order[k]]; f = ff[last, k + 1]
    if (length(m) != length(f)) { print "picture " order[k] ": " length(m) / 2 " macroblocks, ffmpeg " length(f) / 2; exit 1 }
    for (i = 0; i < length(m) / 2; i++) {
      a = substr(m, 2 * i + 1, 2); b = substr(f, 2 * i + 1, 2)
      if (substr(a, 1, 1) != substr(b, 1, 1) || (substr(a, 2, 1) != "?" && substr(a, 2, 1) != substr(b, 2, 1))) {
        if (!bad) print "picture " order[k] " mb " i ": model '" a "', ffmpeg '" b "'"
        bad++
      }
    }
    total += length(m) / 2
  }
  if (bad) { print bad " of " total " macroblock types differ"; exit 1 }
  print total " macroblock types agree"
}
