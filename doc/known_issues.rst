Known issues
============

This is the one list of failing tests, missed targets, features not yet built and
weaknesses found by probes or by reasoning. A failing test stays in the regression
and is listed here as ``* Test ``name`` fails: reason``; the regression runner
reads those lines and reports such a test as known instead of failing the run.

Failing tests
-------------

None listed yet.

Targets not yet measured or missed
----------------------------------

Features not yet built
----------------------

Weaknesses
----------
