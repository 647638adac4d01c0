Known issues
============

Every failing test, missed target and feature not yet built is listed here with its reason.
The test runner reads the lines that begin with ``- test``.

Tests
-----

Targets
-------

Features not yet built
----------------------
