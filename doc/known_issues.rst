Known issues
============

Each line is a missing feature, a missed target or a test that fails, with its
reason. Tests listed here are also named in ``dv/tests/known_failing.txt`` so
that the test run reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
