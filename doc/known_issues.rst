Known issues
============

This is the one list of what does not work yet: features not built, tests
that fail, targets missed and weaknesses found by reasoning. Each entry gives
its reason. A failing test stays in the suite and is named in
``dv/tests/known_failing.list`` so that it does not fail ``make test``.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - FP16 datapath (FP16 direct, F(2x2) and F(4x4), FP32 accumulation, FP16 output)
     - specified in the interface specification; not built. FP16 descriptors are accepted by the checks and their results are undefined
