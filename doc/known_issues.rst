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
   * - Correction path not connected
     - mrt_fdec_fix solves up to two symbol errors per codeword and passes its
       own tests (tb_fdec), but mrt_fdec still reports every flit with nonzero
       syndromes as uncorrectable, and the landing storage patch and the CRC
       update for corrected bytes are not built. Such a flit is NAKed and
       replayed instead.
