# Needs from the environment

The tests use the environment through its documented calls, and take each side's TX TLPs
through `tx_forward` for the completer and the completion catcher in `responders.py`. One
addition would help.

| Need | Why | Used now |
|---|---|---|
| A call of `dv/tests/summary.py` on the build folder at the end of `make test` | A closing table of every test with its verdict and first failure message, rather than a count per module | run by hand after the suite |
