1. Known issues
===============

Every test that is known to fail is listed here with its reason, together with
any missed target and any feature not yet built.

1.1 Failing tests
-----------------

The following table gives each failing test by name and the reason it fails.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
