import random
import re
import sys

# fixed operator list, tried in a seeded order until one applies
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![&|~])&(?![&])", "|"),
    (r"(?<![&|~])\|(?![|])", "&"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r"\+ 1", "- 1"),
    (r"- 1", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" <= (?=[^;]*;)", " <= ~"),
]

text, seed = sys.argv[1], sys.argv[2]
order = list(range(len(OPERATORS)))
random.Random(seed).shuffle(order)
for index in order:
    pattern, replacement = OPERATORS[index]
    match = re.search(pattern, text)
    if match:
        print(text[: match.start()] + replacement + text[match.end():])
        sys.exit(0)
sys.exit(1)
