#!/usr/bin/env python3
# =============================================================================
# apply.py : writes a copy of a file with one mutant line
# =============================================================================
# usage: apply.py SOURCE DEST LINE OLD NEW ; exits 1 when the line lost OLD
import sys

source, dest, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(source).read().split('\n')
if line > len(lines) or old not in lines[line - 1]:
    sys.exit(1)
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(dest, 'w').write('\n'.join(lines))
