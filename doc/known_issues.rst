Known issues
============

Every test or target below is run, and its failure is reported without failing ``make test``.
Each line leaves the list once its cause is fixed.

==============  ==========================================================================
Test or target  Reason
==============  ==========================================================================
coverage        The target is not available yet.
formal          The target is not available yet.
mutants         The target is not available yet.
model           The target is not available yet.
==============  ==========================================================================
