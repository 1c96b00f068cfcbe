# usage: awk -v name=<test> -v items='<what>,<what>' [-v exact='<what>,<what>'] -f dv/unit/result.awk <log>
# An item of items is held to its plan as a floor, and an item also listed in exact must equal it.

function fail(message) {
  print "FAIL " name ": " message
  bad = 1
}

# A missing or unreadable line, or a run without a passing check, is reported without the word
# FAIL, because the mutant run reads that word as a kill and a broken log is no verdict.
function missing(message) {
  print name ": " message
  bad = 1
}

index($0, name ": ") == 1 {
  counts = substr($0, length(name) + 3)
  summary = ""
  next
}

/^[0-9]+ passed, [0-9]+ failed$/ {
  summary = $0
}

END {
  if (name == "" || items == "") {
    missing("no test name or items given")
    exit 1
  }
  if (counts == "") missing("no count line")

  # items such as "12 bursts compared (10 planned)", keyed by what they count
  n = split(counts, item, ", ")
  for (i = 1; i <= n; i++) {
    if (item[i] !~ /^[0-9]+ [a-z][a-z ]* \([0-9]+ planned\)$/) {
      missing("unparsed item \"" item[i] "\"")
      continue
    }
    words = split(item[i], word, " ")
    what = word[2]
    for (w = 3; w < words - 1; w++) what = what " " word[w]
    done[what] = word[1] + 0
    planned[what] = substr(word[words - 1], 2) + 0
  }

  wanted = split(items, want, ",")
  for (i = 1; i <= wanted; i++) listed[want[i]] = 1
  held = split(exact, hold, ",")
  for (i = 1; i <= held; i++) {
    if (!(hold[i] in listed)) missing("exact item " hold[i] " not among the items")
    exactly[hold[i]] = 1
  }

  for (i = 1; i <= wanted; i++) {
    what = want[i]
    if (!(what in done)) missing("no count of " what)
    else if (planned[what] <= 0) fail(what ": none planned")
    else if (done[what] < planned[what]) fail(what ": " done[what] " of " planned[what] " planned")
    else if ((what in exactly) && done[what] != planned[what])
      fail(what ": " done[what] " where exactly " planned[what] " were planned")
  }

  # the summary must come after the count line and show passes and no failure
  if (summary == "") missing("no summary after the count line")
  else {
    split(summary, figure, " ")
    if (figure[1] + 0 == 0) missing("no check passed")
    if (figure[3] + 0 != 0) fail(figure[3] " checks failed")
  }
  if (bad) exit 1
  print name ": every planned count reached"
}
