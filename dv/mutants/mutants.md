# Mutants

These are deliberate test bugs. Each row is a one-line fault in the RTL that
`run.py` applies to a copy of `rtl/` (never to the product) before it runs the
row's catching test, which must then fail. Rows are drawn by `draw.py` and only
ever appended. A row is removed only when it does not build or its line is gone.

| id | unit | file | line | old | new | kind | test |
|----|------|------|------|-----|-----|------|------|
