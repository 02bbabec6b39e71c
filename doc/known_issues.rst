Known issues
============

Each line names a failing test, a missed target or a feature not yet built, with its reason.

