"""Apply one mutant: replace the first OLD on line LINE of FILE with NEW."""
import re
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split('\n')
row = text[line - 1]
if old == '!':
    mutated = re.sub(r'!(?!=)', '', row, count=1)
else:
    mutated = row.replace(old, new, 1)
if mutated == row:
    sys.exit(1)
text[line - 1] = mutated
open(path, 'w').write('\n'.join(text))
