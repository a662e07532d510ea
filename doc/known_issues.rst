Known issues
============

These are the gaps of the block as it stands. Each line gives the reason.
A release has none of the missing features and no known data corruption or
hang.

Failing tests
-------------

Tests listed here stay in the suite. The test runner expects them to fail,
and reports it if one starts to pass.

Missing features
----------------

Unmet targets
-------------

Unrun checks
------------
