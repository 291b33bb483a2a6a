Known issues
============

Every test, target or feature that is known to fail or to be missing has one
row here. The first column names the test as it appears in ``dv/tests.txt``
(add ``[default]`` or ``[lean]`` to name one build only). ``make test`` still
runs these tests, reports them apart and does not fail on them.

===========================  ==========================================================
Test                         Reason
===========================  ==========================================================
===========================  ==========================================================
