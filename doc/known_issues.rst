Known issues
============

Failing tests, missed targets and features not yet built are listed here, one
line each with its reason.

====================================  ==========================================
item                                  reason
====================================  ==========================================
====================================  ==========================================
