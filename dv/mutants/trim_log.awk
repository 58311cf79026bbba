# Keeps a mutant's test log small: a faulty design can report the same error every cycle, which
# wrote logs of gigabytes. Prints the first HEAD lines, every later line that names a test
# result, a summary, a watchdog, a timeout, an error or an assertion (at most CAP of them), and
# the last TAIL lines, in their order, with a count of the lines left out.
# usage: awk -v head=2000 -v tail=200 -v cap=1000 -f trim_log.awk
BEGIN {
  if (head == "") head = 2000
  if (tail == "") tail = 200
  if (cap == "") cap = 1000
}
NR <= head {
  print
  next
}
{
  last[NR % tail] = $0
}
kept < cap && /TEST .* (PASSED|FAILED)|[0-9]+ passed, [0-9]+ failed|watchdog|timed out|timeout|ERROR|FATAL|[Aa]ssert/ {
  marked[NR] = $0
  kept++
}
END {
  first_tail = NR - tail + 1
  if (first_tail <= head) first_tail = head + 1
  left_out = 0
  for (line = head + 1; line < first_tail; line++) {
    if (line in marked) {
      if (left_out > 0) print "[" left_out " lines left out]"
      left_out = 0
      print marked[line]
    } else {
      left_out++
    }
  }
  if (left_out > 0) print "[" left_out " lines left out]"
  for (line = first_tail; line <= NR; line++) print last[line % tail]
}
