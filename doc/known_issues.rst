Known issues
============

Each line names a missing feature, a missed target or a failing test, with its
reason. A test named here is still run by ``make test``; it is expected to fail
until the issue is fixed, and a listed test that passes fails the run so that
the list stays current.

Features not built yet
----------------------

- Multicast replication beyond one copy, WRED and ECN marking, the ECN editor,
  shapers and the PFC watchdog are not built. Their settings exist in the
  register map and have no effect.

Failing tests
-------------

None listed.
