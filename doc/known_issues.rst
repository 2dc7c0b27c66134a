Known issues
============

This is the one list of features not yet built, targets not yet met or not
yet measured, and tests that fail. A failing test is named here as
``check:NAME``, and the test summary reports it without failing the run.

Features not built
------------------

- The key unit (``slx_key``) is not built. The key port is present and idle,
  and ``slx_ring`` completes every secret descriptor with KEY_ERROR. The key
  port rules of the interface specification (request IDs, timeout, one result
  packet per request) and design review rows 3, 11, 12 and 14 are untested.
- Debug halt, step and state readout are not built. The debug window
  registers exist and answer SLVERR unless debug is permitted. Design review
  row 7 is untested.

Targets not measured
--------------------

- ``make perf`` (fast-mode mean, pre- and post-processing cycles and
  sustained-load core occupancy at W = 1,024 with two cores) and
  ``make faults`` (single-bit upset campaign) do not exist yet.
- ``make pnr`` and ``make synth`` have not been run.
- ``make coverage`` does not exist yet.
