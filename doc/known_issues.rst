Known issues
============

This list holds every test that is known to fail, every missed target
and every feature not yet built. A test named here is run by
``make test`` and reported, but its failure does not fail the target.
Each entry starts with the test name, as it stands in ``KNOWN_FAIL`` in
the Makefile, and gives the reason.

Failing tests
-------------

``ftab-unit``
   The flow-table unit testbench compares the design with the reference
   model. The model predates two settled points of the specification: the
   REMOVE statistic counts operations rather than entries, and an
   acknowledgment check against an unknown record is taken as met. The
   sequences that exercise these (``bucket``, ``expiry`` and ``host``)
   fail until the model follows the specification.

Flows not yet available
-----------------------

``make coverage``, ``make formal``, ``make synth`` and ``make pnr`` stop
with an error that says they are not available yet.
