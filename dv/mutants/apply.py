"""Apply one mutant: replace the first OLD with NEW on the line of FILE that holds TEXT.

The line number is where the text stood when the row was drawn. When the file has
changed since, the occurrence of TEXT nearest to that number is taken, so a row
follows its statement and is gone only when the statement is.
"""
import re
import sys

path, line, old, new, wanted = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split('\n')
hits = [i for i, row in enumerate(text) if row.strip() == wanted]
if not hits:
    sys.exit(1)
index = min(hits, key=lambda i: abs(i - (line - 1)))
row = text[index]
if old == '!':
    mutated = re.sub(r'!(?!=)', '', row, count=1)
else:
    mutated = row.replace(old, new, 1)
if mutated == row:
    sys.exit(1)
text[index] = mutated
open(path, 'w').write('\n'.join(text))
print(index + 1)
