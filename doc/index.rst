Isonzo-RDMA documentation
==========================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Contents
   * - `Interface specification <interface.rst>`_
     - Ports, packet formats, protocol rules, registers, reset and the
       figures that tests measure
   * - `Microarchitecture <microarchitecture.rst>`_
     - How the units divide the work and talk to each other
   * - `Rate-update engine <rate_update.rst>`_
     - Congestion control arithmetic and its parameters
   * - `Design review <design_review.rst>`_
     - Faults found in review, their fixes and the tests that cover them
   * - `Protocol models <models.rst>`_
     - The rumur models of the protocol and the context-store pipeline
   * - `Test plan <test_plan.rst>`_
     - Cover points, the tests expected to hit them and the measured hits
   * - `Formal proofs <formal.rst>`_
     - The proved properties of the common parts
   * - `Synthesis <../syn/README.rst>`_
     - Synthesis and timing results
