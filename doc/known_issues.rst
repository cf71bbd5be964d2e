Known issues
============

This list holds every test that is known to fail, every missed target
and every feature not yet built. A test named here is run by
``make test`` and reported, but its failure does not fail the target.
Each entry starts with the test name, as it stands in ``KNOWN_FAIL`` in
the Makefile, and gives the reason.

Failing tests
-------------

No test is known to fail.

Flows not yet available
-----------------------

``make coverage``, ``make formal``, ``make synth`` and ``make pnr`` stop
with an error that says they are not available yet.
