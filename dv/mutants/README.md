# Mutants

`table.tsv` lists deliberate test bugs. Each row is a one-line fault in the RTL
that `run.py` applies to a copy of the tree, never to the product, and runs
against the test named in the row. `draw.py` draws the lines. doc/verification.rst
gives the rules.
